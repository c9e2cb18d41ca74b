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
stf_fcm     21,347  8      2,140     40 % (default), run to global route
stf_lnk     12,591  28     3,296     macro block, 30 %
stf_buf     75,359  64     4,522     over 40,000 cells: needs sub-blocks
stf_csr     105,384 26     5,014     sub-blocks (below), glue 38,651 cells
stf_mcr     118,210 22     2,531     sub-blocks (below), glue 13 macros
stf_adm     178,576 0      4,965     sub-blocks (below), glue 13,635 cells
stf_qm      231,997 0      6,242     sub-blocks (below), glue 14,698 cells [1]_
=========== ======= ====== ========= ==============================================

.. [1] With the per-queue state split out, from ``make synth-unit UNIT=stf_qm
   BUILD=reduced`` (``make synth`` not rerun on it).

Units past about 40,000 cells take too long to route on this machine; they are laid out
as their sub-blocks and glue (the unit less its sub-blocks; glue figures of ``make synth
BUILD=reduced`` of this tree, ``syn/synth_report.py``, Layout blocks). Each glue is a block
of its own, ``<unit>_glue`` (below, Glue blocks).

The layout sub-blocks (unit contracts, Layout blocks) are blocks too. ``make synth`` cuts
each one's netlist from its unit's (the module and what it instantiates, top renamed to
the RTL module name; ``syn/synth_units.py``, ``SUB_BLOCKS``) and leaves the joined
netlist as it was (same SHA-1 after the cut). ``stf_buf_bank`` is ``g_bank[0].g_slice[0]``
(the banks are the same module); ``stf_lnk_mem_<name>`` is the instance ``u_<name>`` of
``stf_lnk_mem``, ``stf_csr_ctr_eq<p>`` and ``_fq<p>`` the event lanes of pipe p,
``stf_qm_node_next`` and ``stf_qm_wq_info`` ``u_next`` and ``u_info.u_wq`` of stf_qm,
``stf_qm_qstate<h>`` its ``g_qstate[h].u_qstate``,
``stf_mcr_rc_tbl<c>`` ``u_rc.g_tbl[c].u_tbl`` of stf_mcr. From ``make synth
BUILD=reduced`` of this tree:

===================== ======= ====== ========= ===========================================
block                 cells   macros port bits layout
===================== ======= ====== ========= ===========================================
stf_buf_xbar          19,518  0      12,762    pin-limited: 7 %, two pin layers, a die of
                                               about 245 um (70 % of the slots); not run
stf_buf_bank          3,554   16     2,061     macro block, 55 %, core 2.2 high for 1 wide
stf_lnk_mem_link      1,351   4      184       macro block, 58 %, core 1.4 high for 1 wide
stf_lnk_mem_next      2,769   8      352       macro block, 56 %, core 2.8 high for 1 wide
stf_lnk_mem_info_lo   3,708   8      504       macro block, 56 %, core 2.8 high for 1 wide
stf_lnk_mem_info_hi   3,621   8      504       macro block, 56 %, core 2.8 high for 1 wide
stf_adm_q             29,863  0      1,772     50 %
stf_adm_pg            36,943  0      2,224     50 %, two pin layers
stf_qm_cnt            25,068  0      182       50 %
stf_qm_node_next      25,721  0      507       50 %
stf_qm_wq_info        37,866  0      974       50 %
stf_qm_qstate0        32,171  0      2,261     50 %, two pin layers
stf_qm_qstate1        32,833  0      2,261     50 %, two pin layers
stf_csr_ctr_eq0       4,963   4      397       macro block, 33 %, 3 um halo
stf_csr_ctr_fq0       6,080   5      490       macro block, 30 %, 3 um halo
stf_csr_ctr_eq1       4,964   4      397       macro block, 33 %, 3 um halo
stf_csr_ctr_fq1       6,036   5      490       macro block, 30 %, 3 um halo
stf_csr_cq            13,467  5      444       macro block, 45 %, 3 um halo
stf_csr_pfc           8,085   2      333       macro block, 50 %, 3 um halo
stf_csr_sweep         17,313  1      501       50 %, 3 um halo
stf_mcr_rc_tbl0       252     8      49        macro block, 30 %, core 1.2 high for 1 wide
stf_mcr_rc_tbl1       252     8      49        macro block, 30 %, core 1.2 high for 1 wide
stf_mcr_out           7,130   0      179       50 %
===================== ======= ====== ========= ===========================================

The blocks of cells only are at 50 %, as stf_cng and stf_sch; at 50 % stf_qm_qstate<h>
and stf_adm_pg get a die of about 90 um whose M4/M5 slots their port bits would fill past
half (61 % and 57 %), so they take pins on M6 and M7 too. stf_buf_xbar's 12,762 port bits
fill 70 % of the slots of two pin layers on a die of about 245 um, which its 4,023 um² of
cells fill to 7 %.

``stf_sch_p*`` is now sized by its cells at 50 % (it was 22 % for an older netlist's
4,651 port bits).

Glue blocks
-----------

``make synth`` writes, for each unit with sub-blocks, the glue netlist: the unit's netlist
with every instance of a sub-block module (or of a copy of it, as stf_buf_bank's) made an
instance of a black box named after its block, the sub-block modules and what only they
instantiate dropped (a Yosys step in ``syn/synth_units.py``). It lies where ``make pnr``
looks for block ``<unit>_glue``
(``build/synth/<build>/stf_<build>_<unit>_glue/results/asap7/stf_<build>_<unit>_glue/base/1_2_yosys.v``);
``make synth-unit`` writes it beside the unit's netlist (``<unit>_glue.v``). The black
boxes' ports are in a file beside it (``…_blackboxes.v``): in the netlist OpenROAD would
link them as empty modules, not macros. ``syn/synth_report.py`` counts the glue netlist's
cells, macros and black boxes in its Layout blocks table and fails when they are not the
unit's less its sub-blocks.

``make pnr BLOCK=stf_mcr_glue`` lays a glue out with each sub-block as a macro:

* ``syn/pnr_run.py`` takes the sub-blocks from the glue netlist (its instances of block
  names) and writes each one's abstract from the sub-block's own run
  (``build/pnr/<build>/<sub-block>``) with the flow's ``generate_abstract`` step: a LEF with
  the occupied layers blocked and a timing model at WC and at BC, from the final layout
  if ``make pnr-report`` finds that run clean, else from its last finished stage
  (``ABSTRACT_SOURCE``: ``5_route``, ``5_1_grt``, ``4_cts``, ``3_place`` or
  ``2_floorplan``); in one ``make pnr`` a glue starts after its unit's sub-blocks. The views
  go to ``build/pnr/<build>/<glue>/abstracts``, the macro, cell and library named after
  the sub-block (a sub-block run's top is its RTL module, which the release tables share),
  and are rewritten only when they change, so a resumed run keeps its finished steps.
  The flow's own ``BLOCKS`` is not used: it looks for the sub-blocks' runs inside the
  glue's work folder, under the glue's nickname.
* ``syn/config.mk`` adds them for a glue block only (``ADDITIONAL_LEFS``, the WC and BC
  Liberty lists), so no other block's config hash changes; the macro placer places them
  with the glue's RAM macros (5 um halo).
* Power: a sub-block's grid brings VDD and VSS up as pins on M6, the top layer of the
  platform grid. ``syn/pnr_glue_pdn.tcl`` (hashed for glue blocks only) adds M7 straps
  (0.288 um every 10.8 um) across the glue, connected to its M6 grid and to the
  sub-blocks' M6 pins. That needs M7 free over a sub-block, as in an abstract of
  placement or global route. A routed sub-block whose nets use M7 has M7 blocked in its
  abstract, and the grid fails (``PDN-0006``, the release tables' final layouts, below):
  the sub-blocks of a glue have to route to M6 only or bring their power pins up on M7.
* The run records each abstract's stage and LEF hash; ``make pnr-report`` prints them and
  fails the glue while an abstract is not from a clean final layout.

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
  block whose netlist is unchanged, and refuses to when the block's config hash is not
  the one its last run recorded (finished steps keep the SDC they ran with); remove
  ``build/pnr/<build>/<block>`` to start afresh.
* The cap counts address space, not resident memory, and glibc reserves address space
  for a malloc arena per thread (up to eight per core). Under a 1,500 MB cap the macro
  placer's partitioner could not start its threads (``std::system_error``, resource
  temporarily unavailable: stf_ing_p1, and the stf_csr sub-blocks at 300 MB resident);
  with ``MALLOC_ARENA_MAX=2`` in the environment of ``make pnr`` the same steps ran
  under that cap. It changes where memory is reserved, not what the tools do.
* ``syn/config.mk`` takes the block as ``STF_BLOCK`` and the build as ``STF_BUILD``; the
  flow skips synthesis and reads ``SYNTH_NETLIST_FILES``.
* A run records, at its start, the commit, the RTL tree, the netlist's SHA-1 and a config
  hash of its block, which ``make pnr-report`` prints: one SHA-1 over the variables
  ``syn/config.mk`` exports, as the flow resolves them for that block (the repository
  path written as ``.``; the netlist and RTL sources left out, as they have hashes of
  their own), and over the SDCs and hook scripts. A setting for one block changes that
  block's hash only. Runs before this hash recorded one SHA-1 over the config files
  (below, Runs: the two for each such run).
* ``syn/pnr.sdc`` takes the clock of ``syn/constraints.sdc`` (2,353 ps), sets the block
  budgets on every port (below, Block budgets) and adds an input drive and an output
  load. There are no timing exceptions.
* ``syn/pnr_corners.tcl`` writes the worst and total slack at WC and BC after the
  floorplan, detailed placement, CTS, global route and final report, and the nets without
  wires after detailed route.
* ``make pnr-report`` (run by ``make pnr``) prints one table (``syn/pnr_report.py``): a row
  per block and stage with cells, macros, pins, core area, utilization, global-route
  overflow or unrouted nets, DRC violations, setup WNS/TNS and hold WNS at both corners,
  run time and peak memory. It fails on a stage not reached, a missing or unparsed
  report, an unrouted net, a DRC violation, or negative setup or hold slack at either
  corner after the final report.

Block budgets
-------------

Each block's run (``syn/pnr.sdc``) and the whole design (``syn/constraints.sdc``, ``make
synth``) are timed at the one clock of 2,353 ps, with delays on every port, reset
included:

=================== ================ ======== ===========================================
ports               max delay        min      what it leaves
=================== ================ ======== ===========================================
block input         0.7 T, 1,647 ps  0        the driving block's 30 % and the top-level
                                              route's 40 % are spent: 30 % to a flop
block output        0.7 T, 1,647 ps  0        30 % from a flop; the route and the
                                              receiving block take the rest
stf_top input       0.3 T, 706 ps    0        the host's flop and route: 70 % inside
stf_top output      0.3 T, 706 ps    0        the same on the host's receiving side
=================== ================ ======== ===========================================

A block's delays count from the clock at its flops (``-reference_pin``, one standard-cell
flop's clock pin; a block without one counts from its port), not at its clock port: the top-level clock tree is to clock every
block's flops at the same time, so a driving flop in another block fires when the
receiving block's flops do, and each side's 30 % is its own whatever its clock insertion.
The minimum of 0 makes the receiving side own hold: an input may change at that edge (a
flop launch, no clk-to-q credited), so a block's hold repair covers its flops' hold on
every input path, and a driver only has to launch after the edge. Counted from the port
instead, a block buys its whole clock insertion in hold buffers on each input: so laid
out (commit d7fbb8b), stf_csr_ctr_eq0, eq1 and fq1 started hold repair after CTS at
−154.7, −154.9 and −182.2 ps at BC (the 20 ps margin included) on 623 to 792 endpoints,
and it stopped at the flow's buffer cap (``RSZ-0060``, 20 % of the cells) with −65.9,
−74.8 and −101.5 ps left; counted from a flop, eq0 and eq1 took 268 and 409 hold buffers and are
clean (Latest results). A path from a block input straight to a block output cannot meet
these budgets (0.7 T + 0.7 T); it needs a register at one end. ``make synth`` times the
reset as a data input too: after ``repair_design`` no reset path limits a unit or the
whole design.

``make pnr-sta [BUILD=reduced] [BLOCK=…] [SYN_DIR=…]`` times each block's netlist under
``syn/pnr.sdc`` before layout (``syn/pnr_sta.py``: ``syn/sta.tcl`` after
``repair_design``, ideal clock, no wires; ``build/pnr/<build>/sta``) and fails on negative
setup slack; hold before the clock tree is printed, not checked. Slack in ps, delays
counted from a flop (with an ideal clock the reference flop's clock arrives at 0, so it
times as counted from the port). Rows marked ¹ are of each unit's netlist of its RTL with its
block-budget registers (``syn/synth_units.py reduced`` with ``STF_SYN_ONLY``), before the
queue-cut walk's small edits in stf_ing, stf_lnk, stf_adm and stf_mcr were joined; the stf_qm rows are of its netlist before the queue-cut walk, and the rows of
stf_buf_bank, stf_csr_ctr, stf_csr_pfc, stf_mcr_rc's tables and stf_mcr_out (RTL
unchanged here) of ``make synth BUILD=reduced`` before this tree's changes:

====================== ======== ======== ======== =================================================
block                  WC setup BC setup BC hold  worst setup path
====================== ======== ======== ======== =================================================
stf_ing_p0, _p1 ¹      −1,315.8 −1,124.4 −40.9    ``i_chg_bucket`` → ``o_rel``
stf_fcm                −1,345.7 −1,135.1 +5.7     ``i_ing_free_valid`` → ``o_mcr_free_ready``
stf_sch_p0 ¹           −1,502.5 −1,211.9 −1.9     ``i_storm`` → ``o_deq_queue``
stf_sch_p1 ¹           −1,490.7 −1,204.2 −1.9     ``i_storm`` → ``o_deq_queue``
stf_rd_p0 ¹            +76.3    +400.8   −42.8
stf_rd_p1 ¹            +70.4    +396.6   −42.8
stf_cng ¹              +107.5   +413.8   +5.2
stf_buf_xbar ¹         +232.5   +475.5   −6.3
stf_buf_bank           +227.9   +460.5   −24.9
stf_lnk_mem_link ¹     +89.3    +294.6   −42.0
stf_lnk_mem_next ¹     +415.8   +542.9   −42.1
stf_lnk_mem_info_lo ¹  +238.9   +458.6   −41.7
stf_lnk_mem_info_hi ¹  +313.7   +495.3   −41.7
stf_adm_q ¹            +66.5    +392.1   +5.7
stf_adm_pg ¹           +62.7    +398.8   +5.7
stf_qm_cnt             −2,430.8 −1,662.3 +5.7     ``i_enq`` → ``o_cut_cells``
stf_qm_node_next       −1,923.9 −1,422.9 −6.3     ``i_rd_node`` → ``o_addr``
stf_qm_wq_info         −1,449.7 −1,189.4 +19.5    ``i_lookup_node`` → ``o_lookup_data``
stf_qm_qstate0         −1,451.5 −1,191.5 +19.8    ``i_deq_queue`` → ``o_deq_next_node``
stf_qm_qstate1         −1,391.8 −1,162.7 +8.4     ``i_deq_queue`` → ``o_deq_head_info``
stf_csr_ctr_eq0, eq1   +376.7   +524.8   −18.8
stf_csr_ctr_fq0, fq1   +376.2   +525.4   −17.0
stf_csr_cq ¹           +86.6    +412.3   −20.0
stf_csr_pfc            +18.0    +379.8   −23.6
stf_csr_sweep ¹        +10.9    +370.8   −24.9
stf_mcr_rc_tbl0, 1     +398.5   +444.5   −23.7
stf_mcr_out            +280.5   +504.6   +10.6
====================== ======== ======== ======== =================================================

stf_sch's window, its port enables and its SP length are registered or
formed ahead; what fails is its dequeue and grant answering their inputs in the same
cycle: ``i_storm``, ``i_q_ready``, ``i_rd_need_job`` and ``i_wd_need_job`` into
``o_deq_*`` and ``i_rq_used``, ``i_rob_free`` and stf_rd's port state into
``o_grant_*`` (−1,236 … −1,328 ps), and the queue heads' TC and ``i_storm`` into the
deficit tables (−24.6 and −9.1 ps).

The glue blocks hold their sub-blocks as black boxes and are not timed alone; of the
units as a whole stf_buf, stf_lnk, stf_csr, stf_adm and stf_mcr pass on this tree's RTL
(+232.5, +89.3, +153.2, +13.4 and +104.3 ps), stf_qm fails (−594.9 ps, a flop into
``o_nf_addr``). The negative hold is
where an input meets a macro pin or a flop with no gate between: the hold repair after
CTS covers it.

Most failing blocks have a combinational path from an input port to an output port (a
same-cycle answer passed on: stf_adm's charge answer through stf_ing, a free's ready on
its valid in stf_fcm, stf_sch's dequeue and grant). Some have an input that feeds more than 0.3 T of logic before a flop
(stf_fcm −912.0 ps into its bank steering, stf_adm_q −668.6, stf_mcr −281.4, stf_sch −24.6, stf_ing −16.9), or a flop
that feeds more than 0.3 T before an output (stf_qm's ``o_nf_addr`` −594.9, stf_adm_q's
``o_chg_min`` −97.9). Layout cannot recover these; each needs a register in the RTL at
one end of the path (known issues). Budgets per port from the flat timing
of ``make synth`` (each boundary pin's arrival plus a route share) would not add up here:
that timing has no wires, its worst path (``u_adm`` through ``u_ing`` into ``u_fcm``,
+334.8 ps) crosses two top-level wires with less slack than one route's share, and each
block's budget would then move with its neighbours' netlists.

The paths between blocks are not timed after placement: there is no top-level run on the
blocks' abstracts. Before placement the flat timing of ``make synth`` covers them (worst
boundary setup +334.8 ps, ``u_adm`` → ``u_fcm``, on the netlist before this tree's
changes; hold at BC −2.3 ps, ``u_buf``'s read
response into ``u_rd``'s ROB macros, which stf_rd's own hold repair now sees with its
inputs' minimum of 0).

Settings
--------

============== ===========================================================================
floorplan      square core, 2 um margin; utilization per block, 40 % by default; a die no
               larger than its cells and port bits need (detailed-route memory, below);
               stf_lnk_mem_link 58 % on a core 1.4 times as high as wide (its four
               fakerams in a row), the other stf_lnk_mem blocks 56 % on one 2.8 times
               (two rows of four), stf_buf_bank 55 % on one 2.2 times (four rows of four),
               stf_mcr_rc_tbl* 30 % on one 1.2 times (two rows of four); the stf_csr
               sub-blocks sized for their macro rows: event lanes 33 %, free-queue lanes
               30 %, stf_csr_cq 45 %, stf_csr_pfc 50 %; the sub-blocks of cells only
               (stf_csr_sweep with its one fakeregfile, stf_mcr_out, those of stf_qm and
               stf_adm) 50 %; stf_buf_xbar 7 %, a die sized for its port bits
pins           M4 left and right, M5 top and bottom, one every two tracks (0.096 um, about
               41 slots per um of die side); stf_rd, stf_ing, stf_qm_qstate*, stf_adm_pg
               and stf_buf_xbar add M6 and M7 (about 74 slots per um); none on an edge stretch that a macro's pin side faces within
               30 um, 5 um on stf_rd (``syn/pnr_pins.tcl``, after macro placement)
macros         5 um halo (10 um channels: about 200 M5 and 270 M3 tracks across for the 138
               pins on a fakeram edge), 3 um on stf_rd's fakeregfiles (each of their 208
               pins has an M4 track of its own) and on the stf_csr sub-blocks' (the same
               fakeregfile_64x64); rows 2 um short of the macros
clock tree     macro clock pins clustered (30 within 50 um) as the flops are, stf_fcm's 12
               in groups of up to 12, stf_buf_bank's 16 in groups of up to 16 and
               stf_mcr_rc_tbl*'s 8 in groups of up to 8 (30 crashed CTS: index out of
               range in ``SinkClustering::findBestMatching``), the stf_csr sub-blocks' in
               groups of their macro count;
               hold closes after routing on stf_sch_p* (three fakeregfiles) and
               stf_lnk_mem_link (four fakerams)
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
stf_lnk_mem_info_lo, 136.7 × 375.7   960     3,307   6,407   8,242   9,564 at 80 %; out of the cap
==================================== ======= ======= ======= ======= =====================

The gcd rows are hand runs of ``detailed_route -droute_end_iter 1`` (2 threads) on the
flow's gcd example laid out on a 137.6 um die (``CORE_UTILIZATION=0.2``); the others are
``make pnr``. glibc's ``MALLOC_MMAP_THRESHOLD_`` and ``MALLOC_TRIM_THRESHOLD_`` left the gcd
growth as it was (881 / 1,460 MB at 10 / 20 % against 903 / 1,482, in the flow's own
step), and so did ``-output_maze`` (649 / 1,261 with it): the memory is held, not
fragmented. ``-droute_end_iter`` (``DETAILED_ROUTE_ARGS``) shortens only the later
passes. The thread count (``NUM_CORES``), the routing layers (M2–M7) and
``ROUTING_LAYER_ADJUSTMENT`` were not varied.

A fit to the clean runs of stf_cng, stf_sch_p0 and stf_lnk_mem_link gives the peak as
about 500 MB, plus 0.24 MB a cell and 0.08 MB a um² of core after global route; it
put stf_sch_p1 at 6.7 GB (7.1 GB measured). By it stf_fcm needs about 11 GB on its
208.7 um die, the eight-macro stf_lnk_mem blocks about 8.8 GB on their cut cores and
stf_buf_bank about 14 GB. It is an estimate from three runs, not a measured figure, and
low for the eight-macro blocks: stf_lnk_mem_info_lo passed 9.5 GB at 80 % of its first
pass (table above), and stf_lnk_mem_next peaked at 9.9 GB.

stf_cng's older die had been sized for 4,655 port bits, 4,229 of which reached no cell, at
20 % utilization: a quarter of that die held more than the 7 GB cap. Its netlist now has
445 port bits and the die is sized by its cells. The pin-limited blocks (stf_rd, stf_ing)
take pins on two layers a side, which halves the die their port bits need.

Gate-level simulation
---------------------

``make gls [GLS_BUILD=reduced] [GLS_SYN_DIR=…] [GLS_MEM_MB=8000]`` (outside CI) simulates
the joined netlist that ``make synth`` left (``build/synth/<build>/stf_<build>.v``) with
the platform's standard-cell models (``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and
models of the RAM macros (``dv/gls``); it fails when the netlist or a tool is missing.
The netlist rewrite and each build and run are capped at ``GLS_MEM_MB`` of address space
(``prlimit --as``), so a process past it fails instead of taking memory from a layout run.

* Macro models: ``dv/gls/macro_models.py`` writes one module per black-box stub of
  ``syn/macros`` (same name and pins as the netlist's macro instances, which the
  platform's ``fakeram*.v`` do not all have) on ``stf_gls_ram_sp`` (one port: read data
  the next cycle, held over writes and idle cycles) or ``stf_gls_ram_rf`` (fakeregfile:
  write mask, a read of the row written in the same cycle returns the old word), the
  behavior the synthesis views of the RAM wrappers assume. An unknown enable, write
  enable or address loses the array.
* ``gls-netlist``: the macro models, and the netlist for Verilator
  (``dv/gls/cell_assigns.py``): each combinational cell instance becomes an ``assign`` per
  output, the gate primitives of the cell's platform model folded into one expression;
  each flop (``DFFHQx4``, ``DFFHQNx*``) a ``reg`` and an ``always`` block. Any other cell
  stays an instance, for which the Verilator build has no model, so it fails. An Icarus
  bench written with it checks each cell kind the netlist uses against the platform's
  model: every 0/1/x input pattern of a combinational cell, 64 clock edges of a flop with
  0, 1 and x on D; one mismatch fails.
* ``gls-smoke``: the top-level bench (``tb_top``) and test ``GLS_TEST`` (``smoke``: unicast
  traffic on both pipes, six multicast frames, an errored and a runt frame; expected
  values from the reference model) under Verilator, the rewritten netlist in place of the
  RTL, C++ at -O0. Verilator is two-state: flops and RAMs start random
  (``+verilator+rand+reset+2``), X is the reset check's.
* ``gls-reset``: ``dv/gls/tb_gls_reset.sv`` under Icarus on the netlist as synthesized,
  the whole SEQ library with its UDPs, so every flop and macro starts at X. Reset is held
  16 cycles with idle inputs; every control output (``o_ig_tready``, ``o_eg_tvalid``,
  ``o_pfc_xoff``, ``o_pready``, ``o_pslverr``, ``o_init_done``, ``o_irq``) must be 0 or 1
  from the last reset cycle on, ``o_init_done`` must rise within NC / NB + 200 cycles,
  and two APB reads after it (``ID``, ``STATUS``) must complete with known data, the ID
  value and the init bit. Timing checks and delays are off (zero-delay models).

Why the rewrite: Verilator keeps every cell instance's ports, internal wires and gate
primitives until it has inlined and scoped them, and its inlining of the flop instances
grows faster than their count. The build with the platform's models was stopped at 35
minutes and 5.96 GB on an earlier tree's netlist, still verilating; on this tree's, with
the combinational cells as assigns and the flops still instances, at 15 minutes and
3.9 GB, still inlining. The cost on one unit (``make gls-unit UNIT=stf_cng BUILD=reduced
[GLS_FORM=cells] [GLS_COPT=-O1]``, 14,059 cells of which 1,174 flops; a machine shared
with other builds):

========================= ===================== ========== ================ ========
netlist form, C++         Verilator wall / CPU  its peak   C++ CPU, 2 jobs  C++ peak
========================= ===================== ========== ================ ========
cells (platform models)   55.2 s / 16.6 s       308 MB     29.1 s           297 MB
assigns and regs, -O0     17.8 s / 7.8 s        121 MB     25.8 s           298 MB
assigns and regs, -O1     27.3 s / 9.4 s        121 MB     41.8 s           373 MB
========================= ===================== ========== ================ ========

That is 21.9 KB a cell as cells and 8.6 KB as assigns and regs (whole netlist with the
bench: 8.5 KB). -O1 was left out for its compile time; its run speed was not measured on
the whole netlist. Verilator's ``--build`` kept its 4.9 GB through the compile and put the
C++ in two files a job (about 2.4 GB of compiler each, near 9 GB together; first run
below), so ``gls-smoke`` verilates, then builds with ``make`` in about ``GLS_GROUPS`` (16)
files a kind. Verilator reports one UNOPTFLAT (``stf_mcr``'s ``o_cpy`` port vector, whose
bits feed one another through other units at the vector level Verilator orders by, as the
RTL builds' vectors do); it costs speed only.

Run on the netlist of the RTL before this tree's changes to stf_sch, stf_ing, stf_csr, stf_mcr
and stf_adm, not rerun on this tree's (``make synth BUILD=reduced``: 590,017 cells, of which 65,844
``DFFHQx4`` flops, 70 cell kinds, 195 macros; SHA-1 ecb8f4adc46b), ``make gls
GLS_SYN_DIR=… VJOBS=2``, the machine shared with a synthesis run and layout runs
(2026-12-21):

=================== ============================================ ==========================
step                result                                       time, peak memory
=================== ============================================ ==========================
gls-netlist         pass: 524,173 cells as assigns, 65,844       13.3 s, 0.65 GB
                    flops as regs; cell check 70 kinds, 3,459
                    patterns, no mismatch
gls-smoke build     pass                                         Verilator 478 s wall,
                                                                 5.01 GB; C++ 295 s wall,
                                                                 430 s CPU on 2 jobs,
                                                                 1.43 GB
gls-smoke run       pass: ``TEST PASS smoke``, seed 11: 25       97 s
                    frames kept, 10 copies, a runt and an
                    errored frame dropped, 603 counters read
                    against the model
gls-reset           pass: 0 unknown samples from the last reset  iverilog 72 s, 6.62 GB;
                    cycle to 1,129 cycles after it;              vvp 183 s, 2.39 GB
                    ``o_init_done`` at cycle 1,025 (NC / NB =
                    1,024); ID and STATUS read as specified
=================== ============================================ ==========================

So ``make gls`` passes on this tree's netlist, each process under the 8,000 MB cap.

Runs
----

The runs of this tree's config are in Latest results. The runs below are on the earlier
budgets (every port at the host's 0.3 T, no minimum delay). State of each block of the
reduced build on them (``make pnr BUILD=reduced``, netlists of ``make synth
BUILD=reduced`` or ``make synth-unit``; details below):

=================== ================================================================
block               state
=================== ================================================================
stf_cng             clean
stf_ing_p0          clean (its netlist is the one ``make synth`` leaves on this tree,
                    the same SHA-1 once the source paths of the ``src`` attributes are
                    removed)
stf_sch_p0          clean
stf_lnk_mem_link    clean on its second attempt (a smaller die); detailed route out of
                    memory on the first
stf_fcm             global route clean on its second attempt; detailed route not run
stf_sch_p1          clean (detailed route resumed from the global route of its first run)
stf_lnk_mem_next    clean on a die cut to its macros (its second run)
stf_rd_p0           out of memory in detailed route at a 7 GB cap, twice
stf_rd_p1           global route clean (run to global route only)
stf_ing_p1          not run; its netlist differs from stf_ing_p0's in one connection
                    (which ``i_cfg`` bit a gate takes), so stf_ing_p0's result does not
                    stand for it. A run to global route under a 1,500 MB cap, beside a
                    detailed route, stopped in macro placement: the partitioner could
                    not start its threads (``std::system_error``, resource temporarily
                    unavailable), with one core as with three
stf_lnk_mem_info_lo out of memory in detailed route at a 10 GB cap on its second attempt
                    (the first found no macro placement); global route clean
stf_lnk_mem_info_hi global route clean on a die cut to its macros; detailed route not run
stf_buf_bank        global route clean on its second attempt (the first crashed in CTS);
                    detailed route not run
stf_buf_xbar        not run
stf_qm_cnt          not run, nor are stf_qm_node_next, stf_qm_wq_info, stf_qm_qstate0 and
                    _1, stf_adm_q and stf_adm_pg
stf_mcr_rc_tbl0     clean on its second attempt (the first crashed in CTS)
stf_mcr_rc_tbl1     clean on its second attempt (the first crashed in CTS)
stf_csr_ctr_eq0     clean
stf_mcr_out         clean
stf_csr_ctr_fq0     clean
stf_csr_ctr_fq1     clean
stf_csr_cq          clean
stf_csr_sweep       clean
stf_csr_ctr_eq1     clean on its third run (30 %, a 6,000 MB cap); detailed route out of
                    memory on the first two (33 %, 3,500 and 4,500 MB caps)
stf_csr_pfc         clean on its second attempt (45 %); detailed route out of memory on
                    the first (50 %, a 4,500 MB cap), five violations left from its
                    fourth pass on
stf_mcr_glue        trials, not clean (below): to global route on placement abstracts of
                    the release tables, clean to CTS on global-route ones; on their
                    final layouts the power grid fails
=================== ================================================================

Config hashes of the runs (``syn/pnr_run.py``, Running): the runs before the per-block
hash recorded the SHA-1 of the config files; the block hash below is that of the same
block on the config of the run's commit, and on this tree's unless a change is named.

==================== ================ ============ =======================================
run                  recorded         block hash   this tree
==================== ================ ============ =======================================
stf_cng (both runs)  885ae7f5c9c3     5225df5ed12e the same
stf_rd_p0            885ae7f5c9c3     65e4584e879e the same
stf_ing_p0           3ad03ed3efee     7e6ccc1e579e the same
stf_sch_p0           3ad03ed3efee,    4d67cfaabef4 the same
                     a8469da166e6
stf_lnk_mem_next 1st 3ad03ed3efee     6172f7cfa21a e6e9e3bb8a53 (56 %, 2.8 high), its 2nd
stf_lnk_mem_link 1st 3ad03ed3efee     5f6a812fa412 855a268304db (58 %, 1.4 high), its 2nd
stf_fcm 1st          3ad03ed3efee     b34cace7b80d dc3ac9af4044 (CTS groups of 12), its 2nd
stf_buf_bank 1st     13d6191fede9     13d6191fede9 4bd63cdfb72a (CTS groups of 16), its 2nd
==================== ================ ============ =======================================

stf_mcr_glue, trials (``make pnr BUILD=reduced BLOCK=stf_mcr_glue
SYN_DIR=build/synth/reduced PNR_MEM_MB=2600 PNR_MIN_FREE_MB=1500 PNR_STAGE=…``, RTL
95a290513a71). The glue netlist (4bacf87343ec) is ``syn/synth_units.py``'s glue step on
the stf_mcr netlist of ``make synth BUILD=reduced`` of that RTL before ``u_out`` was cut
out: 35,543 cells, 13 RAM macros and the two release tables as black boxes. The release
tables ran on settings not in this config (30 %, a core 1.2 high for 1 wide, CTS groups
of 8; block hashes 674b622b1185 and 84e49fb54859): global route clean, WC setup +918.2
ps, hold +139.0 / +69.8 ps (``syn/reports/pnr_stf_mcr_rc_tbl.rpt``); a run with the same
hashes is clean to the final report (0 DRC, WC / BC setup +947.5 / +1,218.4 ps, hold
+136.3 / +66.1 ps), and the third trial took its abstracts from a copy of it.

1. Abstracts from the tables' placement (config 423fa2f60b88, CTS groups of 15;
   ``syn/reports/pnr_stf_mcr_glue_trial1.rpt``). Die 285.3 um a
   side (core 79,046 um² at 40 %), 2,613 pins on M4 and M5; the M7 straps reach both
   tables (at least 126 M6–M7 vias a net in each). Global route left no overflow (4.8 %
   of the M2–M7 resources). The timing is not the design's: a placement abstract's
   clock pin is the table's unbuffered clock net (401.6 fF, no insertion delay), which
   the glue's clock reached 1.24 ns late at BC; hold repair put about fifty buffers on
   each path into the tables' ports, and global route's repair then found those paths
   failing setup (worst endpoint ``u_rc/g_tbl[0].u_tbl/i_raddr[3]``).

   ========== ====== ========= ======== ======== ======== ======== ===== =====
   stage      cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
   ========== ====== ========= ======== ======== ======== ======== ===== =====
   floorplan  36,128           +659.8   +863.3   +50.2    −0.6     156   481
   place      46,923           +205.7   +812.0   +67.1    +9.6     1,132 1,156
   cts        51,387           −9.8     +572.9   +23.7    −206.2   447   931
   grt        52,000 0         −896.9   −850.0   −409.8   −1,545.5 2,048 1,847
   ========== ====== ========= ======== ======== ======== ======== ===== =====

   The first CTS crashed as stf_fcm's did (22 macro clock pins in groups of up to 30).

2. Abstracts from the tables' global route (clock pin 12.9 fF, 99.6 ps insertion at BC;
   ``B=build/t2``, ``PNR_STAGE=cts``, config 90c9d9641e31;
   ``syn/reports/pnr_stf_mcr_glue_trial2.rpt``): clean to CTS, no total negative slack;
   the worst WC path is ``u_out``'s into the port ``o_cpy`` (+38.0 ps), the worst hold
   path at BC into a refcount RAM (+20.0 ps). Global route not run (the first trial's
   took 2,048 s on the loaded machine).

   ========== ====== ======== ======== ======== ======== ===== =====
   stage      cells  WC setup BC setup WC hold  BC hold  s     MB
   ========== ====== ======== ======== ======== ======== ===== =====
   floorplan  36,128 +659.8   +863.3   +50.2    −0.6     147   481
   place      46,930 +192.4   +811.9   +64.9    +8.2     851   1,156
   cts        48,238 +37.3    +686.2   +27.9    +19.7    175   915
   ========== ====== ======== ======== ======== ======== ===== =====

3. Abstracts from the tables' clean final layouts (``B=build/t3``, ``PNR_STAGE=cts``;
   ``syn/reports/pnr_stf_mcr_glue_trial3.rpt``): the power grid fails, ``PDN-0006`` (VSS
   on M6 is blocked by obstructions on M7 for ``u_rc/g_tbl[0].u_tbl``): the routed tables
   use M7, which their abstracts block whole (Glue blocks, power).

The three configs differ in the abstracts' folder only (the block hash covers
``STF_ABSTRACT_DIR``); the first trial's floorplan and placement ran on 7694498bdea1, the
same less the CTS groups.

By the estimate of Detailed-route memory the glue's detailed route would take about 20
GB (52,000 cells on a 79,046 um² core); not run.

stf_sch_p0 (``make synth-unit UNIT=stf_sch PIPE=0 BUILD=reduced``: netlist 7a02ac6fb91c,
the same as ``make synth``'s d3cae3adfd54 once the ``src`` paths are removed; three
fakeregfile_32x46; ``make pnr BUILD=reduced BLOCK=stf_sch_p0
SYN_DIR=build/synth/reduced/unit/stf_sch_p0 PNR_MEM_MB=9000 PNR_CORES=2
PNR_MIN_FREE_MB=1500``, run of 2026-12-20 16:02 UTC: commit a5cfd9b1eb2d, RTL
95a290513a71, config 3ad03ed3efee; resumed at 16:58 UTC with commit 3102673440a9, config
a8469da166e6, the file hash of that commit; block hash 4d67cfaabef4 throughout): 83.8 um
die at 50 %, 1,125 pins on M4/M5; clean to global route (19.4 % of the resources, no overflow). The memory
guard stopped detailed route once at 10 % of its first pass (the machine under 1.5 GB
free), and it started again from pin access. The first pass left 4,317 violations, the
first optimization pass 529 and the last none: 0 DRC violations, all 23,534 nets
routed; 5,085 s and 6,721 MB peak in that detailed route. Final WC / BC setup +62.8 /
+520.5 ps, hold +97.8 / +25.3 ps, no total negative slack at either corner; 6,947 s in
all:

========== ====== ========= ======== ======== ======== ======== ===== =====
stf_sch_p0 cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
========== ====== ========= ======== ======== ======== ======== ===== =====
floorplan  22,229           +262.7   +617.6   +47.9    −1.9     174   416
place      23,665           +79.8    +518.2   +66.1    +8.0     434   667
cts        23,970           +78.0    +517.7   +98.3    +20.4    148   559
grt        23,970 0         +48.9    +492.3   +99.2    +34.8    979   868
drt        –      0         –        –        –        –        5,085 6,721
final      23,970           +62.8    +520.5   +97.8    +25.3    127   972
========== ====== ========= ======== ======== ======== ======== ===== =====

stf_lnk_mem_link (netlist 8168a83b0ed5 as ``make synth BUILD=reduced`` cuts it; four
fakeram7_2048x39, 20.3 × 166.6 um each, in a row; 184 pins on M4/M5). First attempt
(``make pnr BUILD=reduced BLOCK=stf_lnk_mem_link SYN_DIR=<make synth BUILD=reduced>
PNR_MEM_MB=6000 PNR_CORES=2 PNR_MIN_FREE_MB=1500``, run of 2026-12-20 16:17 UTC, started
with a 3,500 MB cap and resumed at detailed route with 6,000): 189.4 um square die at
40 %, a third of it empty beside the macros; clean to global route, and detailed route
ran out of the 6,000 MB cap (5,786 MB peak) between 40 % and 50 % of its first pass, with
44 violations:

================ ====== ========= ======== ======== ======== ======== ===== =====
stf_lnk_mem_link cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
================ ====== ========= ======== ======== ======== ======== ===== =====
floorplan        1,441            +786.3   +868.5   +102.6   +50.0    56    318
place            8,952            +711.4   +834.1   +104.4   +50.9    165   588
cts              8,996            +710.2   +833.5   +105.0   +43.2    17    422
grt              8,996  0         +706.6   +831.3   +105.9   +41.2    80    726
drt              –      –         –        –        –        –        780   5,786
================ ====== ========= ======== ======== ======== ======== ===== =====

The second attempt, on the core cut to the macros (58 %, 1.4 high for 1 wide; ``make pnr
BUILD=reduced BLOCK=stf_lnk_mem_link SYN_DIR=<make synth BUILD=reduced> PNR_STAGE=grt
PNR_MEM_MB=6500 PNR_CORES=2 PNR_MIN_FREE_MB=1500``, run of 2026-12-20 16:55 UTC: commit
3102673440a9 and the change of db2d302, config 855a268304db): die 134.1 × 186.2 um, 70 %
of the first one's area; clean to global route (1.9 % of the resources, no overflow).
Its detailed route ran from the global route of that run (resumed with ``make pnr
BUILD=reduced BLOCK=stf_lnk_mem_link SYN_DIR=<make synth BUILD=reduced> PNR_MEM_MB=8000
PNR_CORES=2 PNR_MIN_FREE_MB=1500``, 2026-12-20 18:29 UTC, commit 1843bedebd92, the same
config 855a268304db): 0 DRC violations, no unrouted net, 1,330 s and 4,366 MB peak; final
WC / BC setup +708.4 / +832.6 ps, hold +104.5 / +50.9 ps; 1,571 s in all.

================ ====== ========= ======== ======== ======== ======== ===== =====
stf_lnk_mem_link cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
================ ====== ========= ======== ======== ======== ======== ===== =====
floorplan        1,441            +786.3   +868.5   +102.6   +50.0    36    319
place            8,194            +681.5   +819.0   +104.3   +50.9    72    521
cts              8,238            +681.6   +819.2   +104.9   +39.8    12    397
grt              8,238  0         +671.6   +815.8   +97.3    +38.0    60    621
drt              –      0         –        –        –        –        1,330 4,366
final            8,238            +708.4   +832.6   +104.5   +50.9    61    642
================ ====== ========= ======== ======== ======== ======== ===== =====

stf_fcm (``make synth-unit UNIT=stf_fcm BUILD=reduced``: netlist 6d8a7f8a12a6, the same as
``make synth``'s 69d41bcae3e3 once the ``src`` paths are removed; four fakeram7_2048x39
and four fakeregfile_32x46): 208.7 um square die at 40 %, 2,140 pins on M4/M5. The first
attempt (``make pnr BUILD=reduced BLOCK=stf_fcm SYN_DIR=build/synth/reduced/unit/stf_fcm
PNR_STAGE=grt PNR_MEM_MB=8000 PNR_CORES=2 PNR_MIN_FREE_MB=1500``, run of 2026-12-20 16:09
UTC) crashed in CTS on the macro clock net (12 sinks in groups of up to 30: an index out
of range in ``SinkClustering::findBestMatching``). The second, the same command with
groups of up to 12 (resumed at CTS; run of 16:39 UTC: commit a5cfd9b1eb2d and the
change of 3102673, config dc3ac9af4044), is clean to global route: 4.5 % of the M2–M7
resources, no overflow, no total negative slack after placement's repair:

========= ====== ========= ======== ======== ======== ======== ===== =====
stf_fcm   cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
========= ====== ========= ======== ======== ======== ======== ===== =====
floorplan 22,209           +29.2    +747.3   +82.9    +14.8    116   420
place     30,193           −23.4    +664.4   +87.2    +17.1    539   833
cts       30,748           +25.2    +663.6   +68.7    +20.1    226   679
grt       31,150 0         +24.8    +661.2   +78.2    +20.0    998   1,167
========= ====== ========= ======== ======== ======== ======== ===== =====

(WC total negative slack −128.8 ps after placement.) Detailed route was not run: on
stf_lnk_mem_link's first die (189.4 um, a tenth of the cells) it took 5.9 GB in half of
the first pass, so this die likely needs more than the 9 GB there was; a die cut to the
macros, as for stf_lnk_mem_link, comes first.

stf_sch_p1 (netlist 733d6bac5af6 of ``make synth BUILD=reduced``, three
fakeregfile_32x46), clean. ``make pnr BUILD=reduced BLOCK=stf_sch_p1 SYN_DIR=<make synth
BUILD=reduced> PNR_STAGE=grt PNR_MEM_MB=4000 PNR_CORES=2 PNR_MIN_FREE_MB=1500``, run of
2026-12-20 17:12 UTC (commit 3102673440a9, config 0b50f4e1a326), took it to global route:
83.5 um die at 50 %, 1,125 pins; 19.7 % of the resources, no overflow; BC hold −1.9 ps
before the clock tree, +21.3 ps after it. Detailed route resumed from that global route
with ``make pnr BUILD=reduced BLOCK=stf_sch_p1 SYN_DIR=<make synth BUILD=reduced>
PNR_MEM_MB=9000 PNR_CORES=3 PNR_MIN_FREE_MB=1500`` (run of 20:49 UTC, commit
c3279a35830e, the same config 0b50f4e1a326). A resume with a 7,000 MB cap had been stopped
by hand at the end of the first pass: 6,452 MB resident, and stf_sch_p0 had grown by
475 MB in its second pass. The first pass left 4,598 violations, the next 464, 330, 3 and
none: 0 DRC violations, no unrouted net, 4,610 s and 7,078 MB peak (in the second pass,
over 7,300 MB of address space). Final WC / BC setup +57.1 / +496.6 ps, hold +94.2 / +26.8 ps,
no total negative slack at either corner:

========== ====== ========= ======== ======== ======== ======== ===== =====
stf_sch_p1 cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
========== ====== ========= ======== ======== ======== ======== ===== =====
floorplan  22,105           +306.3   +634.0   +47.9    −1.9     118   415
place      23,542           +77.2    +527.3   +57.6    +3.3     279   723
cts        23,852           +74.3    +525.9   +90.5    +21.3    141   651
grt        23,852 0         +32.6    +484.0   +92.0    +33.8    738   867
drt        –      0         –        –        –        –        4,610 7,078
final      23,852           +57.1    +496.6   +94.2    +26.8    114   958
========== ====== ========= ======== ======== ======== ======== ===== =====

stf_rd_p1 (netlist 926d15472ffa of ``make synth BUILD=reduced``, 16 fakeregfile_64x64;
``make pnr BUILD=reduced BLOCK=stf_rd_p1 SYN_DIR=<make synth BUILD=reduced>
PNR_STAGE=grt PNR_MEM_MB=3000 PNR_CORES=2 PNR_MIN_FREE_MB=1500``, run of 2026-12-20 17:49
UTC: commit db2d30239e0f, config 98803cf322da): 123.2 um die (stf_rd_p0: 123.1) at
40 %, 4,347 pins on M4–M7; clean to global route (13.9 % of the resources, no
overflow). Run to global route only; its detailed route needs what stf_rd_p0's does:

========== ====== ========= ======== ======== ======== ======== ===== =====
stf_rd_p1  cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
========== ====== ========= ======== ======== ======== ======== ===== =====
floorplan  14,261           +534.6   +897.1   +100.2   +42.7    145   391
place      20,933           +213.9   +833.6   +80.3    +20.6    527   726
cts        21,249           +536.3   +832.6   +90.0    +23.6    207   650
grt        21,256 0         +448.3   +832.3   +93.5    +21.5    603   904
========== ====== ========= ======== ======== ======== ======== ===== =====

stf_lnk_mem_next (netlist 66371114d5a7 as ``make synth BUILD=reduced`` cuts it, eight
fakeram7_2048x39; ``make pnr BUILD=reduced BLOCK=stf_lnk_mem_next SYN_DIR=<make synth
BUILD=reduced> PNR_STAGE=grt PNR_MEM_MB=6000 PNR_CORES=2 PNR_MIN_FREE_MB=1500``, run of
2026-12-20 16:17 UTC, config 3ad03ed3efee): 266.2 um square die at 40 %, 352 pins; clean
to global route (1.4 % of the resources, no overflow). Run to global route only: its die
is twice stf_lnk_mem_link's first, whose detailed route ran out of 6 GB:

================ ====== ========= ======== ======== ======== ======== ===== =====
stf_lnk_mem_next cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
================ ====== ========= ======== ======== ======== ======== ===== =====
floorplan        2,936            +725.5   +840.1   +102.5   +50.0    149   338
place            17,544           +593.2   +762.2   +101.6   +49.8    286   781
cts              17,600           +592.9   +762.1   +43.1    +45.7    17    506
grt              17,606 0         +587.8   +757.5   +100.2   +43.5    110   1,039
================ ====== ========= ======== ======== ======== ======== ===== =====

The eight-macro stf_lnk_mem blocks (stf_lnk_mem_next, stf_lnk_mem_info_lo and
stf_lnk_mem_info_hi; netlists 66371114d5a7, 5930e5ed5220 and 08232ab40b45 as ``make synth
BUILD=reduced`` cuts them) on a core cut to their macros as stf_lnk_mem_link's was. The
first try, one row of eight at 58 % on a core 0.75 times as high as wide
(stf_lnk_mem_info_lo: die 256.0 × 193.0 um), stopped in macro placement: with 4 % of
slack across the row the placer found no solution (``MPL-0040``). The second, two rows of
four at 56 % on a core 2.8 times as high as wide (``syn/config.mk``), places them with a
28 um strip of cells between the rows: ``make pnr BUILD=reduced
BLOCK="stf_lnk_mem_info_lo stf_lnk_mem_info_hi stf_lnk_mem_next" SYN_DIR=<make synth
BUILD=reduced> PNR_STAGE=grt PNR_MEM_MB=4500 PNR_CORES=3 PNR_MIN_FREE_MB=1500``, runs of
2026-12-20 20:31 to 20:46 UTC (commit a292614bb5a6 and the change of c3279a3, then
c3279a35830e; configs 704a83ee7f1d, 59a8efb1929d and e6e9e3bb8a53). Dies 136.7 × 375.7 um
(stf_lnk_mem_next 136.4 × 374.8), about 49,300 um² of core, 72 % of stf_lnk_mem_next's
first; clean to global route, no overflow (4.3 %, 2.8 % and 2.8 % of the M2–M7
resources):

=================== ====== ========= ======== ======== ======== ======== ===== =====
stf_lnk_mem_info_lo cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
=================== ====== ========= ======== ======== ======== ======== ===== =====
floorplan           3,794            +786.7   +868.9   +102.6   +50.0    103   336
place               18,065           +113.5   +513.7   +101.0   +49.5    119   757
cts                 18,113           +112.8   +513.3   +56.6    +45.8    20    484
grt                 18,119 0         +179.9   +541.0   +103.3   +50.8    81    887
=================== ====== ========= ======== ======== ======== ======== ===== =====

=================== ====== ========= ======== ======== ======== ======== ===== =====
stf_lnk_mem_info_hi cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
=================== ====== ========= ======== ======== ======== ======== ===== =====
floorplan           3,706            +787.4   +868.9   +102.6   +50.0    134   336
place               17,649           +330.3   +640.5   +100.7   +49.4    153   662
cts                 17,711           +329.6   +640.2   +31.2    +34.8    28    483
grt                 17,711 0         +337.9   +637.1   +75.2    +42.3    89    872
=================== ====== ========= ======== ======== ======== ======== ===== =====

================ ====== ========= ======== ======== ======== ======== ===== =====
stf_lnk_mem_next cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
================ ====== ========= ======== ======== ======== ======== ===== =====
floorplan        2,936            +725.5   +840.1   +102.5   +50.0    75    335
place            16,757           +503.3   +727.7   +101.7   +49.8    143   651
cts              16,816           +502.4   +727.5   +100.0   +27.3    21    475
grt              16,816 0         +494.7   +724.9   +104.6   +27.6    63    854
================ ====== ========= ======== ======== ======== ======== ===== =====

stf_lnk_mem_next is clean: its detailed route resumed from that global route (``make pnr
BUILD=reduced BLOCK=stf_lnk_mem_next SYN_DIR=<make synth BUILD=reduced> PNR_MEM_MB=11500
PNR_CORES=3 PNR_MIN_FREE_MB=1500``, run of 22:32 UTC, commit 437b1cd39ff2, the same
config e6e9e3bb8a53). The first pass left 332 violations, the next 12, 8 and none:
0 DRC violations, no unrouted net, 2,841 s and 9,852 MB peak (in the second pass; the
cap was 11,500 MB, stf_lnk_mem_info_lo's 10,000 MB ran out at 9,683). Final WC / BC setup
+533.9 / +748.6 ps, hold +100.8 / +48.6 ps, no total negative slack at either corner:

================ ====== ========= ======== ======== ======== ======== ===== =====
stf_lnk_mem_next cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
================ ====== ========= ======== ======== ======== ======== ===== =====
floorplan        2,936            +725.5   +840.1   +102.5   +50.0    75    335
place            16,757           +503.3   +727.7   +101.7   +49.8    143   651
cts              16,816           +502.4   +727.5   +100.0   +27.3    21    475
grt              16,816 0         +494.7   +724.9   +104.6   +27.6    63    854
drt              –      0         –        –        –        –        2,841 9,852
final            16,816           +533.9   +748.6   +100.8   +48.6    96    1,059
================ ====== ========= ======== ======== ======== ======== ===== =====

Detailed route of stf_lnk_mem_info_lo, resumed from that global route (``make pnr
BUILD=reduced BLOCK=stf_lnk_mem_info_lo SYN_DIR=<make synth BUILD=reduced>
PNR_MEM_MB=10000 PNR_CORES=3 PNR_MIN_FREE_MB=1500``, run of 22:10 UTC, commit
e60f6f5715e8, the same config 704a83ee7f1d), ran out of the 10,000 MB cap (``Error: out of
memory``, 9,683 MB peak) between 80 % and 90 % of its first pass, with 378 violations at
80 % and 1,156 s in the step. Half of the memory was taken in the first 20 % of the pass
(Detailed-route memory). The block is listed with its global-route figures.

stf_buf_bank (netlist 8e88f115614b as ``make synth BUILD=reduced`` cuts it, sixteen
fakeram7_256x256 of 33.3 × 84 um with their pins on one 84 um edge; 2,061 pins on M4/M5),
on a core cut to four rows of four macros (55 %, 2.2 high for 1 wide): die 197.1 × 428.9
um, core 81,938 um². The first attempt (``make pnr BUILD=reduced BLOCK="stf_buf_bank"
SYN_DIR=<make synth BUILD=reduced> PNR_STAGE=grt PNR_MEM_MB=2500 PNR_CORES=3
PNR_MIN_FREE_MB=1500``, run of 2026-12-20 20:54 UTC: commit c3279a35830e, config
13d6191fede9) crashed in CTS on the macro clock net as stf_fcm's did (16 sinks in groups
of up to 30, ``SinkClustering::findBestMatching``). The second, the same command with
groups of up to 16 (resumed at CTS; run of 21:09 UTC: commit e60f6f5715e8, config
4bd63cdfb72a), is clean to global route: 27.3 % of the M2–M7 resources, no overflow
once the router's extra iterations had cleared the congestion in the channels in front of
the macro pins (3,273 s in global route). Detailed route not run: by the estimate of
Detailed-route memory it needs about 14 GB.

============ ====== ========= ======== ======== ======== ======== ===== =====
stf_buf_bank cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
============ ====== ========= ======== ======== ======== ======== ===== =====
floorplan    3,554            +1,169.1 +1,401.7 +206.2   +102.3   128   365
place        27,318           +437.0   +858.9   +245.7   +119.8   535   873
cts          27,343           +24.5    +553.9   +202.4   +119.0   69    701
grt          28,079 0         +27.0    +602.9   +247.0   +121.6   3,273 1,569
============ ====== ========= ======== ======== ======== ======== ===== =====

stf_mcr_rc_tbl0 (netlist c0d49ef31a5a as ``make synth BUILD=reduced`` cuts it, eight
fakeregfile_128x64 of 8.4 × 33.6 um and 252 cells; 49 pins on M4/M5), on a core cut
for two rows of four macros (30 %, 1.2 high for 1 wide): die 83.6 × 99.5 um, core
7,576 um². The first attempt (``make pnr BUILD=reduced BLOCK="stf_mcr_rc_tbl0
stf_mcr_rc_tbl1" SYN_DIR=<make synth BUILD=reduced> PNR_JOBS=2 PNR_MEM_MB=2500
PNR_CORES=2 PNR_MIN_FREE_MB=1500``, run of 2026-12-21 00:17 UTC: commit 2ccddd2d4c33,
config 563c870d9e0e) crashed in CTS on the macro clock net as stf_fcm's did (eight sinks
in groups of up to 30). The second, the same command with groups of up to eight
(resumed at CTS; run of 00:31 UTC: commit 8f3256944c88, config 674b622b1185), is clean
to global route (6.1 % of the M2–M7 resources, no overflow); its detailed route ran out
of the 2,500 MB cap at 40–50 % of the first pass (2,185 MB at 40 %) and resumed from
that global route with ``PNR_MEM_MB=3500`` (run of 00:39 UTC, the same commit and
config). The first pass left 115 violations, the next 10, 4, 1, 1 and none: 0 DRC
violations, no unrouted net, 1,753 s and 2,819 MB peak in that detailed route. Final
WC / BC setup +947.5 / +1,218.4 ps, hold +136.3 / +66.1 ps, no total negative slack at
either corner:

=============== ====== ========= ======== ======== ======== ======== ===== =====
stf_mcr_rc_tbl0 cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
=============== ====== ========= ======== ======== ======== ======== ===== =====
floorplan       1,170            +1,339.7 +1,385.7 +170.3   +84.7    153   320
place           4,337            +1,124.3 +1,330.8 +135.8   +67.6    133   457
cts             4,349            +949.0   +1,179.1 +136.3   +68.3    20    346
grt             4,349  0         +918.2   +1,197.8 +139.0   +69.8    43    508
drt             –      0         –        –        –        –        1,753 2,819
final           4,349            +947.5   +1,218.4 +136.3   +66.1    53    488
=============== ====== ========= ======== ======== ======== ======== ===== =====

stf_mcr_rc_tbl1 (netlist 651cbaf3f68c; the same floorplan, commands and commits, config
84e49fb54859: its own hash, as the block's name is in the flow's design name) took the
same course: CTS crashed on the first attempt, the second ran out of the 2,500 MB cap at
30–40 % of the first pass (2,030 MB at 30 %), and its detailed route resumed from that
global route with ``PNR_MEM_MB=3500`` (run of 01:10 UTC, ``MALLOC_ARENA_MAX=2`` in the
environment: Running). Clean: 0 DRC violations (115, 10, 4, 1, 1 and none after each
pass), no unrouted net; every stage's slack and cell count equal to stf_mcr_rc_tbl0's,
1,526 s and 2,887 MB peak in detailed route, 1,942 s in all:

=============== ====== ========= ======== ======== ======== ======== ===== =====
stf_mcr_rc_tbl1 cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
=============== ====== ========= ======== ======== ======== ======== ===== =====
floorplan       1,170            +1,339.7 +1,385.7 +170.3   +84.7    165   320
place           4,337            +1,124.3 +1,330.8 +135.8   +67.6    142   457
cts             4,349            +949.0   +1,179.1 +136.3   +68.3    19    346
grt             4,349  0         +918.2   +1,197.8 +139.0   +69.8    41    513
drt             –      0         –        –        –        –        1,526 2,887
final           4,349            +947.5   +1,218.4 +136.3   +66.1    49    487
=============== ====== ========= ======== ======== ======== ======== ===== =====

The fit of Detailed-route memory puts each table at about 2.2 GB (4,349 cells, 7,576
um²), 0.6–0.7 GB under what they took: as on the eight-macro stf_lnk_mem blocks, the fit is
low for a die mostly of macros.

The stf_csr sub-blocks (netlists as ``make synth BUILD=reduced`` cuts them; event lanes
four fakeregfile_64x64, free-queue lanes and stf_csr_cq five, stf_csr_pfc two), each on a
square core sized for its macro row with 3 um halos (Settings). Each went to global
route with ``make pnr BUILD=reduced BLOCK="stf_csr_ctr_eq0 stf_csr_ctr_eq1
stf_csr_ctr_fq0 stf_csr_ctr_fq1 stf_csr_pfc stf_csr_cq" SYN_DIR=<make synth
BUILD=reduced> PNR_STAGE=grt PNR_MEM_MB=1500 PNR_CORES=2 PNR_MIN_FREE_MB=1500``, one
block after another (runs of 2026-12-21 00:47 to 01:47 UTC, commits 8f3256944c88 to
b8ef96c95946, which changed no setting of these blocks). A first pass of that command
stopped each block in macro placement, the partitioner unable to start its threads
under the cap; with ``MALLOC_ARENA_MAX=2`` (Running) each resumed there and reached
global route with no overflow. Detailed route resumed from that global route, one block
at a time, with ``PNR_MEM_MB=3500`` (same environment).

stf_csr_ctr_eq0 (netlist 3cb6d9909111, config adfd25dced4f), clean: die 71.5 um square,
core 4,534 um², 397 pins; global route 9.9 % of the M2–M7 resources. Detailed route (run
of 01:37 UTC, commit 0d02f94b4703) left 721 violations after the first pass, then 80, 29
and none: 0 DRC violations, no unrouted net, 1,388 s and 3,110 MB peak (the fit of
Detailed-route memory: 2.6 GB). Final WC / BC setup +907.4 / +1,417.8 ps, hold +68.3 /
+18.6 ps, no total negative slack at either corner:

=============== ====== ========= ======== ======== ======== ======== ===== =====
stf_csr_ctr_eq0 cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
=============== ====== ========= ======== ======== ======== ======== ===== =====
floorplan       5,225            +1,317.9 +1,466.0 +76.9    +34.5    135   335
place           7,137            +973.3   +1,350.5 +77.8    +23.5    162   482
cts             7,194            +949.2   +1,373.7 +67.6    +21.3    43    368
grt             7,216  0         +860.6   +1,388.9 +70.3    +20.2    245   548
drt             –      0         –        –        –        –        1,388 3,110
final           7,216            +907.4   +1,417.8 +68.3    +18.6    34    548
=============== ====== ========= ======== ======== ======== ======== ===== =====

The sub-blocks below ran on the netlists of ``make synth BUILD=reduced`` of RTL tree
434607273519 (2026-12-21), which cut stf_qm_qstate0 and _1 and stf_mcr_out too. Each went
to global route first, ``make pnr BUILD=reduced BLOCK=<block> SYN_DIR=<make synth
BUILD=reduced> PNR_STAGE=grt PNR_MEM_MB=1500 PNR_MIN_FREE_MB=1500 PNR_CORES=2``
(``MALLOC_ARENA_MAX=2``, Running; stf_csr_sweep 2,000, stf_qm_llsum 1,900), and its
detailed route resumed from that global route with the same command less ``PNR_STAGE``,
under the cap named; several ran side by side on the shared machine, their caps 11,000 MB
together at most (13,000 after 03:10 UTC). Commits 0e22bd96aeef and later; a block's
config hash is the same for its global route and its detailed route.

stf_mcr_out (netlist 1eb7e64ad0c7, config 03e3bc5a0016), clean: die 49.0 um square at
50 %, core 1,999 um², 179 pins; global route 10.7 % of the M2–M7 resources, no
overflow. Detailed route (``PNR_MEM_MB=3000``, run of 03:00 UTC) left 1,246 violations
after the first pass, then 81, 17 and none: 0 DRC violations, no unrouted net, 835 s
and 2,737 MB peak (the fit of Detailed-route memory: 2.4 GB). Final WC / BC setup
+629.7 / +1,125.2 ps, hold +103.6 / +51.5 ps, no total negative slack at either corner;
1,246 s in all:

=========== ====== ========= ======== ======== ======== ======== ===== =====
stf_mcr_out cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
=========== ====== ========= ======== ======== ======== ======== ===== =====
floorplan   7,130            +1,221.7 +1,445.8 +104.0   +50.9    33    343
place       7,264            +781.8   +1,213.9 +103.9   +51.3    83    482
cts         7,405            +620.1   +1,111.8 +104.5   +52.1    27    462
grt         7,405  0         +572.8   +1,067.7 +105.4   +52.4    233   528
drt         –      0         –        –        –        –        835   2,737
final       7,405            +629.7   +1,125.2 +103.6   +51.5    35    530
=========== ====== ========= ======== ======== ======== ======== ===== =====

stf_csr_ctr_fq0 (netlist 6b6bb2ee0b7b, config 8dcd2939ee27), clean: die 82.7 um square
at 30 %, core 6,156 um², five macros, 490 pins; global route 10.2 % of the M2–M7
resources, no overflow. Detailed route (``PNR_MEM_MB=4500``, run of 03:07 UTC) left 1,261
violations after the first pass, then 140, 57 and none: 0 DRC violations, no unrouted
net, 1,155 s and 3,815 MB peak (the fit: 3.1 GB). Final WC / BC setup +853.7 / +1,381.4
ps, hold +76.0 / +26.6 ps, no total negative slack at either corner; 1,607 s in all:

=============== ====== ========= ======== ======== ======== ======== ===== =====
stf_csr_ctr_fq0 cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
=============== ====== ========= ======== ======== ======== ======== ===== =====
floorplan       6,408            +1,254.0 +1,441.4 +76.9    +36.6    142   340
place           8,747            +917.8   +1,299.8 +77.7    +23.4    93    503
cts             8,837            +905.1   +1,347.8 +70.7    +20.5    27    387
grt             8,852  0         +844.8   +1,352.0 +73.2    +20.6    152   588
drt             –      0         –        –        –        –        1,155 3,815
final           8,852            +853.7   +1,381.4 +76.0    +26.6    38    617
=============== ====== ========= ======== ======== ======== ======== ===== =====

stf_csr_ctr_fq1 (netlist 9fcc21f1f362, config 84b05efd9974), clean: die 82.6 um square
at 30 %, core 6,152 um², five macros, 490 pins; global route 10.1 % of the M2–M7
resources, no overflow. Detailed route (``PNR_MEM_MB=4500``, run of 03:16 UTC) left 1,016
violations after the first pass, then 113, 49, 2, 2 and none: 0 DRC violations, no
unrouted net, 1,204 s and 4,237 MB peak (the fit: 3.1 GB; resident 3.3 GB at most in the
first pass, 3.5 GB in the second and 3.9 GB in the third). Final WC / BC setup +978.0 /
+1,400.8 ps, hold +77.0 / +27.5 ps, no total negative slack at either corner; 1,705 s in
all:

=============== ====== ========= ======== ======== ======== ======== ===== =====
stf_csr_ctr_fq1 cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
=============== ====== ========= ======== ======== ======== ======== ===== =====
floorplan       6,364            +1,254.0 +1,441.4 +76.9    +36.6    172   339
place           8,719            +986.8   +1,301.9 +77.5    +23.2    112   504
cts             8,867            +1,021.3 +1,343.1 +77.2    +19.9    34    393
grt             8,867  0         +962.7   +1,360.5 +77.5    +28.3    138   591
drt             –      0         –        –        –        –        1,204 4,237
final           8,867            +978.0   +1,400.8 +77.0    +27.5    45    594
=============== ====== ========= ======== ======== ======== ======== ===== =====

stf_csr_ctr_eq1 (netlist 7d646b6981fd, config 53b4bf11f4f4), clean to global route (die
71.5 um square at 33 %, core 4,531 um², 397 pins; 10.0 % of the M2–M7 resources, no
overflow); detailed route out of memory in both runs on these settings. Its first pass left 885
violations, the next 77 and 47, and from the fourth on five stayed (an M1 spacing, a V3
cut spacing, two M4 shorts and an M4 end-of-line keepout) while each pass took more
memory: resident 2.3 GB in the first pass, 2.5 GB in the second, 4.1 GB at 80 % of the
sixth. The first run (``PNR_MEM_MB=3500``, of 02:58 UTC) ran out of the cap at 40 % of
a pass past the fourth (3,381 MB peak), the second (``PNR_MEM_MB=4500``, run of 03:28
UTC) at 80 % of it (4,305 MB peak, 926 s). stf_csr_ctr_eq0, the same module on the same
settings, had cleared its violations in the fourth pass.

=============== ====== ========= ======== ======== ======== ======== ===== =====
stf_csr_ctr_eq1 cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
=============== ====== ========= ======== ======== ======== ======== ===== =====
floorplan       5,226            +1,317.9 +1,466.0 +76.9    +34.5    92    335
place           7,107            +1,039.8 +1,381.8 +77.5    +27.7    64    482
cts             7,152            +1,016.7 +1,401.4 +73.0    +20.3    31    367
grt             7,152  0         +907.2   +1,395.0 +70.9    +34.7    131   549
drt             –                –        –        –        –        926   4,305
=============== ====== ========= ======== ======== ======== ======== ===== =====

The third run, at 30 % (``syn/config.mk``; config 43bb7fe020db; ``make pnr
BUILD=reduced BLOCK=stf_csr_ctr_eq1 SYN_DIR=<make synth BUILD=reduced> PNR_MEM_MB=6000
PNR_MIN_FREE_MB=1500 PNR_CORES=2``, run of 04:22 UTC from the floorplan), is clean: die
74.8 um square, core 4,981 um²; global route 8.8 % of the resources, no overflow. Detailed
route left 839 violations after the first pass, then 79, 47, 2, 2 and none: the sixth
pass cleared the last two and took 5.1 GB resident where the first five had taken 2.4 to
2.7 GB. 0 DRC violations, no unrouted net, 749 s and 5,601 MB peak. Final WC / BC setup
+968.8 / +1,436.1 ps, hold +76.4 / +37.5 ps, no total negative slack at either corner;
1,046 s in all. The first two runs' sixth pass had reached 4.1 GB and was still growing
when their caps ran out; this one's took 5.1 GB: a detailed route on these blocks needs
room for a sixth pass of about twice the first's memory.

=============== ====== ========= ======== ======== ======== ======== ===== =====
stf_csr_ctr_eq1 cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
=============== ====== ========= ======== ======== ======== ======== ===== =====
floorplan       5,226            +1,317.9 +1,466.0 +76.9    +34.5    110   335
place           7,179            +1,035.9 +1,332.5 +77.4    +24.3    58    486
cts             7,241            +1,030.3 +1,401.6 +76.7    +20.4    25    475
grt             7,241  0         +951.5   +1,412.8 +77.1    +38.6    72    549
drt             –      0         –        –        –        –        749   5,601
final           7,241            +968.8   +1,436.1 +76.4    +37.5    32    566
=============== ====== ========= ======== ======== ======== ======== ===== =====

stf_csr_pfc (netlist a8420c725cef, config f7ecd8e257b1), clean to global route (die
58.6 um square at 50 %, core 2,960 um², two macros, 333 pins; 12.7 % of the M2–M7
resources, no overflow); detailed route out of memory on this first attempt. As on
stf_csr_ctr_eq1's first runs, the
first pass left 1,403 violations, the next 140 and 87, and from the fourth on five stayed
(four M1 and one M3 metal spacing) while each pass took more memory: resident 2.5 GB in
the first pass, 2.8 GB in the second, 4.0 GB at 40 % of the sixth, where the 4,500 MB
cap ran out (``PNR_MEM_MB=4500``, run of 03:43 UTC; 4,307 MB peak, 959 s). A start with
a 4,000 MB cap was stopped by hand a minute into detailed route for the larger cap.

=========== ====== ========= ======== ======== ======== ======== ===== =====
stf_csr_pfc cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
=========== ====== ========= ======== ======== ======== ======== ===== =====
floorplan   8,212            +959.2   +1,321.0 +77.4    +22.4    108   348
place       9,247            +736.3   +1,208.1 +87.0    +28.2    100   498
cts         9,388            +941.6   +1,333.4 +81.4    +38.2    31    389
grt         9,388  0         +890.5   +1,301.3 +84.3    +38.4    251   567
drt         –                –        –        –        –        959   4,307
=========== ====== ========= ======== ======== ======== ======== ===== =====

The second attempt, at 45 % (``syn/config.mk``; config ca80614730fb; to global route
with ``PNR_STAGE=grt PNR_MEM_MB=1000``, run of 04:25 UTC from the floorplan, then
detailed route resumed from it with ``PNR_MEM_MB=6000``, run of 04:39 UTC), is clean:
die 61.6 um square, core 3,289 um²; global route 11.5 % of the resources, no overflow.
Detailed route left 1,530 violations after the first pass, then 132, 68 and none: 0 DRC
violations, no unrouted net, 788 s and 3,150 MB peak. Final WC / BC setup +946.5 /
+1,337.2 ps, hold +72.4 / +35.1 ps, no total negative slack at either corner; 1,198 s in
all:

=========== ====== ========= ======== ======== ======== ======== ===== =====
stf_csr_pfc cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
=========== ====== ========= ======== ======== ======== ======== ===== =====
floorplan   8,212            +959.2   +1,321.0 +77.4    +22.4    173   348
place       9,287            +761.3   +1,215.9 +79.8    +34.2    71    502
cts         9,426            +960.3   +1,336.6 +72.4    +35.0    22    393
grt         9,426  0         +898.3   +1,299.6 +74.7    +37.5    112   574
drt         –      0         –        –        –        –        788   3,150
final       9,426            +946.5   +1,337.2 +72.4    +35.1    32    576
=========== ====== ========= ======== ======== ======== ======== ===== =====

stf_csr_cq (netlist ab13dd4733c3, config a72590deaf9f), clean: die 84.1 um square at
45 %, core 6,370 um², five macros, 444 pins; global route 16.3 % of the M2–M7 resources,
no overflow. Detailed route (``PNR_MEM_MB=7000``, run of 03:42 UTC; a start with a
6,400 MB cap was stopped by hand a minute in, for the larger cap) left 4,600 violations
after the first pass, then 1,029, 830, 35 and none: 0 DRC violations, no unrouted net,
2,293 s and 4,984 MB peak (the fit: 4.8 GB). Final WC / BC setup +299.7 / +1,051.5 ps,
hold +76.5 / +20.0 ps, no total negative slack at either corner; 3,195 s in all:

========== ====== ========= ======== ======== ======== ======== ===== =====
stf_csr_cq cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
========== ====== ========= ======== ======== ======== ======== ===== =====
floorplan  13,805           +379.2   +1,057.9 +76.9    +36.0    205   377
place      15,422           +107.6   +900.4   +77.5    +22.1    270   661
cts        15,588           +347.4   +1,054.3 +76.8    +20.3    61    482
grt        15,619 0         +259.0   +988.1   +77.2    +20.1    286   743
drt        –      0         –        –        –        –        2,293 4,984
final      15,619           +299.7   +1,051.5 +76.5    +20.0    80    789
========== ====== ========= ======== ======== ======== ======== ===== =====

stf_csr_sweep (netlist 3431d1f71727, config 43b82b978df3), clean: die 72.7 um square at
50 %, core 4,685 um², one macro, 501 pins; global route 17.6 % of the M2–M7 resources, no
overflow. Detailed route (``PNR_MEM_MB=5900``, run of 04:00 UTC) left 3,800 violations
after the first pass, then 647, 444, 18, 2, 2 and none: 0 DRC violations, no unrouted
net, 2,247 s and 5,355 MB peak (the fit: 5.2 GB). Final WC / BC setup +309.6 / +1,026.6
ps, hold +73.1 / +13.2 ps, no total negative slack at either corner; 3,132 s in all:

============= ====== ========= ======== ======== ======== ======== ===== =====
stf_csr_sweep cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
============= ====== ========= ======== ======== ======== ======== ===== =====
floorplan     17,376           +569.7   +1,125.6 +76.1    +15.6    215   391
place         17,964           +139.8   +918.9   +76.6    +17.1    213   689
cts           18,159           +361.1   +1,059.2 +72.4    +32.7    73    583
grt           18,159 0         +277.3   +987.2   +71.5    +27.5    309   758
drt           –      0         –        –        –        –        2,247 5,355
final         18,159           +309.6   +1,026.6 +73.1    +13.2    75    767
============= ====== ========= ======== ======== ======== ======== ===== =====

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

Synthesis
---------

``make synth [BUILD=reduced]`` synthesizes bottom-up with the OpenROAD flow's synthesis
step (Yosys with slang, ``syn/config.mk``): each unit alone, then ``stf_top`` with the
units as black boxes, then one netlist. OpenSTA times it (``syn/sta.tcl``,
``syn/constraints.sdc``: 2,353 ps, the host's 0.3 T on every port, minimum 0; Block
budgets) at WC and BC, as synthesized and after ``repair_design``, before placement: ideal
clock, no wire load, reset timed. ``syn/synth_report.py`` prints cells per unit, macros, failing
endpoints per unit, both corners, the 20 worst paths by unit, and run time and peak memory
per step, and fails on a missing section. ``make synth-unit UNIT=… [PIPE=n]`` runs one
unit alone the same way. Both write each unit's glue netlist (Glue blocks).

Figures after ``repair_design``, on a machine shared with layout runs and simulations
(peak memory of the reduced run not measured whole; its largest unit took 0.82 GB). The
default build was synthesized on earlier RTL and timed on the earlier top-level
constraints (no minimum delay, reset left out); not rerun. The reduced row is the netlist
of the RTL before this tree's block-budget registers and queue-cut walk (587,783 cells),
timed by ``make synth-timing BUILD=reduced`` on this tree's constraints (its report in
``syn/reports/``). This tree's RTL was synthesized unit by unit only (``make synth
BUILD=reduced``, stopped for time before stf_mcr, stf_csr, stf_fcm and the whole-design
timing): stf_qm 201,308 cells, stf_adm 92,464, stf_cng 29,536, stf_buf 34,299, stf_sch
22,132 a pipe, stf_ing 17,656, stf_rd 12,928, stf_lnk 12,459.

=================== ========= ====== ==================== ========== ============ ============
``make synth``      std cells macros WC setup WNS         BC setup   hold WC / BC run time,
                                                          WNS                     peak memory
=================== ========= ====== ==================== ========== ============ ============
``BUILD=default``   1,245,974 392    +71.2 ps, 0 failing  +1,182.4   +47.3 / −2.3 58 min,
                                                          ps         ps           6.6 GB
``BUILD=reduced``   587,783   195    +334.8 ps, 0 failing +1,201.5   −17.4 / −7.9 12 min
                                                          ps         ps
=================== ========= ====== ==================== ========== ============ ============

Worst paths: default, stf_qm's lossless-sum enqueue lane (per-port sums since removed
from stf_qm), short of the +150 ps aim; reduced, stf_adm's charge answer into stf_fcm's bank steering. Hold with an
ideal clock fails where an stf_top input reaches a flop with no gate between (reduced:
−7.9 ps at BC, 2,349 endpoints in stf_ing; the input's minimum delay is 0) and where a
flop drives a RAM macro's pins directly (−2.3 ps, 2,048 endpoints: stf_buf's read
response into the two stf_rd ROB macros); each receiving block's hold repair after its
clock tree is to close them (Block budgets).

Cells per unit against the area budgets:

================== =============== ======= =============== =========
unit               reduced         budget  default         budget
================== =============== ======= =============== =========
stf_qm             187,179         60,000  482,392         150,000
stf_adm            80,327          80,000  221,162         200,000
stf_csr            97,811          75,000  189,658         100,000
stf_sch (a pipe)   22,060 / 21,956 20,000  56,956 / 57,638 40,000
stf_fcm            21,869          30,000  46,022          70,000
stf_mcr            35,446          50,000  41,940          70,000
stf_buf            33,734          55,000  34,662          140,000
stf_cng            14,059          15,000  26,153          30,000
stf_rd (a pipe)    13,075 / 13,170 20,000  18,954 / 18,941 25,000
stf_ing (a pipe)   17,736          25,000  17,894          25,000
stf_lnk            11,625          –       15,708          –
**total**          **587,783**     530,000 **1,245,974**   1,000,000
================== =============== ======= =============== =========

Latest results
--------------

On this tree's config (the block budgets above), ``make pnr BUILD=reduced BLOCK=…
PNR_MEM_MB=7000 PNR_CORES=3 PNR_MIN_FREE_MB=1500`` with ``MALLOC_ARENA_MAX=2``, on the
netlists of this tree's ``make synth BUILD=reduced`` (RTL 434607273519), 2026-12-21;
``make pnr-report`` prints the table (``syn/reports/pnr_<block>.rpt``), slack in ps:

================ ============ ==================================================== ====== =====
block            config       result                                               s      MB
================ ============ ==================================================== ====== =====
stf_mcr_rc_tbl0  0cf19a310f7b clean: 0 unrouted, 0 DRC; WC / BC setup +190.6 /     891    3,024
                              +370.4, hold +119.3 / +25.6; 4,513 cells, 49 pins,
                              32.1 % of 7,576 µm²
stf_mcr_rc_tbl1  7d0d89a8aa95 clean: 0 unrouted, 0 DRC; WC / BC setup +190.6 /     1,021  3,052
                              +370.4, hold +119.3 / +25.6; 4,513 cells, 49 pins,
                              32.1 % of 7,576 µm²
stf_csr_ctr_eq0  3c10277427b3 clean: 0 unrouted, 0 DRC; WC / BC setup +300.7 /     1,226  3,164
                              +493.9, hold +55.9 / +15.2; 7,463 cells, 397 pins,
                              35.7 % of 4,534 µm²
stf_csr_ctr_eq1  80176f2cebe9 clean: 0 unrouted, 0 DRC; WC / BC setup +264.2 /     1,418  3,328
                              +491.1, hold +52.8 / +16.0; 7,642 cells, 397 pins,
                              32.7 % of 4,981 µm²
stf_mcr_out      fc81d5322e93 clean: 0 unrouted, 0 DRC; WC / BC setup +99.6 /      1,713  3,637
                              +421.3, hold +37.8 / +17.9; 7,478 cells, 179 pins,
                              52.5 % of 1,999 µm²
stf_csr_ctr_fq0  a431e4a2c76e clean: 0 unrouted, 0 DRC; WC / BC setup +203.3 /     4,449  4,008
                              +448.1, hold +53.5 / +16.4; 9,209 cells, 490 pins,
                              32.6 % of 6,156 µm²
stf_csr_ctr_fq1  f02d2575dd3b clean: 0 unrouted, 0 DRC; WC / BC setup +162.5 /     2,855  6,340
                              +416.4, hold +41.0 / +16.5; 9,261 cells, 490 pins,
                              32.7 % of 6,152 µm²
================ ============ ==================================================== ====== =====

stf_csr_pfc (config b7ca455ec637, +18.0 ps before layout) was clean to global route (WC /
BC setup +18.2 / +344.7 ps, hold +45.6 / +22.3 ps, no overflow) and was stopped in
detailed route's first optimization pass (1,554 violations after the first) for the
machine's 17:00 UTC stop.

stf_csr_ctr_fq0 and fq1 ran with ``PNR_CORES=2`` beside other jobs (netlists 82f8025a0c10
and abd4f2a9e8d2, RTL cd59bec66de8; ``stf_csr_ctr`` is unchanged since). The blocks that
fail setup before layout (Block budgets) are not run on this config, nor are
stf_buf_bank (about 14 GB in detailed route), the glue blocks, stf_adm_q and stf_adm_pg
(over a block's cells) and the blocks whose RTL changed here and pass before layout
(time).

The runs below are each block's latest on the earlier budgets (every port at the host's
0.3 T, no minimum delay): none is on this tree's config. On the sources named (RTL: the
tree hash the run recorded; this tree's RTL differs from 95a290513a71 in stf_qm only); a
glue is not clean while an abstract is not from a clean final layout. Stage by stage and
the commands' detail: Runs.

.. list-table::
   :header-rows: 1
   :widths: 14 8 30 48

   * - block
     - date
     - sources
     - result
   * - ``stf_cng``
     - 2026-12-21
     - RTL 434607273519 (this tree), config 5225df5ed12e, netlist c73cb7a1a740 (without source paths;
       91650ea1e472 whole) of ``make synth BUILD=reduced``
     - clean: 0 unrouted, 0 DRC; WC / BC setup +172.6 / +574.4 ps, hold +94.9 / +46.5 ps;
       14,457 cells, 469 pins, 51.4 % of 3,224 µm²; 1,721 s, 4,380 MB (``make pnr
       BUILD=reduced BLOCK=stf_cng PNR_MEM_MB=6000 PNR_MIN_FREE_MB=1500``)
   * - ``stf_ing_p0``
     - 2026-12-20
     - RTL 2772ddea58ed (``stf_ing`` as on this tree), config 3ad03ed3efee, netlist
       c114826e8d1d of ``make synth BUILD=reduced``
     - clean: 0 unrouted, 0 DRC; WC / BC setup +425.5 / +702.9 ps, hold +86.5 / +23.9 ps;
       21,103 cells, 4,369 pins, 55.0 % of 6,844 µm²; 6,013 s, 7,360 MB (``make pnr
       BUILD=reduced BLOCK=stf_ing_p0 PNR_MEM_MB=11000 PNR_MIN_FREE_MB=1500``)
   * - ``stf_rd_p0``
     - 2026-12-20
     - RTL 743e56d12b0c (``stf_rd`` as on this tree), config 885ae7f5c9c3
     - global route clean (WC +461.0 ps, hold +85.6 / +20.1 ps); detailed route out of its
       7 GB cap at 80–90 % of the first pass: fails
   * - ``stf_sch_p0``
     - 2026-12-20
     - RTL 95a290513a71, config a8469da166e6 (block hash 4d67cfaabef4), netlist
       7a02ac6fb91c of ``make synth-unit UNIT=stf_sch PIPE=0 BUILD=reduced``
     - clean: 0 unrouted, 0 DRC; WC / BC setup +62.8 / +520.5 ps, hold +97.8 / +25.3 ps;
       23,970 cells, 1,125 pins, 52.6 % of 6,327 µm²; 6,947 s, 6,721 MB (``make pnr
       BUILD=reduced BLOCK=stf_sch_p0 PNR_MEM_MB=9000 PNR_MIN_FREE_MB=1500``)
   * - ``stf_lnk_mem_link``
     - 2026-12-20
     - RTL 95a290513a71, config 855a268304db, netlist 8168a83b0ed5 of ``make synth
       BUILD=reduced``
     - clean (core cut to its row of macros): 0 unrouted, 0 DRC; WC / BC setup +708.4 /
       +832.6 ps, hold +104.5 / +50.9 ps; 8,238 cells, 184 pins, 59.1 % of 23,663 µm²;
       1,571 s, 4,366 MB (``make pnr BUILD=reduced BLOCK=stf_lnk_mem_link PNR_MEM_MB=8000
       PNR_MIN_FREE_MB=1500``)
   * - ``stf_fcm``
     - 2026-12-20
     - RTL 95a290513a71, config dc3ac9af4044, netlist 6d8a7f8a12a6 of ``make synth-unit
       UNIT=stf_fcm BUILD=reduced``
     - CTS groups of up to 12: global route clean, no overflow; WC / BC setup +24.8 /
       +661.2 ps, hold +78.2 / +20.0 ps; 31,150 cells, 2,140 pins, 41.0 % of 41,819 µm²;
       1,879 s, 1,167 MB to global route (``make pnr BUILD=reduced BLOCK=stf_fcm
       PNR_STAGE=grt``); detailed route not run
   * - ``stf_sch_p1``
     - 2026-12-20
     - RTL 95a290513a71, config 0b50f4e1a326, netlist 733d6bac5af6 of ``make synth
       BUILD=reduced``
     - clean: 0 unrouted, 0 DRC; WC / BC setup +57.1 / +496.6 ps, hold +94.2 / +26.8 ps;
       23,852 cells, 1,125 pins, 52.7 % of 6,280 µm²; 6,000 s, 7,078 MB (``make pnr
       BUILD=reduced BLOCK=stf_sch_p1 PNR_MEM_MB=9000 PNR_MIN_FREE_MB=1500``, detailed
       route resumed from global route)
   * - ``stf_lnk_mem_next``
     - 2026-12-20
     - RTL 95a290513a71, config e6e9e3bb8a53, netlist 66371114d5a7 of ``make synth
       BUILD=reduced``
     - clean (core cut to two rows of four macros): 0 unrouted, 0 DRC; WC / BC setup
       +533.9 / +748.6 ps, hold +100.8 / +48.6 ps; 16,816 cells, 352 pins, 57.1 % of
       49,029 µm²; 3,239 s, 9,852 MB (``make pnr BUILD=reduced BLOCK=stf_lnk_mem_next
       PNR_MEM_MB=11500 PNR_MIN_FREE_MB=1500``, detailed route resumed from global route)
   * - ``stf_lnk_mem_info_lo``
     - 2026-12-20
     - RTL 95a290513a71, config 704a83ee7f1d, netlist 5930e5ed5220 of ``make synth
       BUILD=reduced``
     - core cut to two rows of four macros: global route clean, no overflow; WC / BC setup
       +179.9 / +541.0 ps, hold +103.3 / +50.8 ps; 18,119 cells, 504 pins, 57.1 % of
       49,292 µm²; detailed route out of its 10 GB cap at 80–90 % of the first pass (9,683
       MB; ``make pnr BUILD=reduced BLOCK=stf_lnk_mem_info_lo PNR_MEM_MB=10000
       PNR_MIN_FREE_MB=1500``): fails
   * - ``stf_lnk_mem_info_hi``
     - 2026-12-20
     - RTL 95a290513a71, config 59a8efb1929d, netlist 08232ab40b45 of ``make synth
       BUILD=reduced``
     - core cut to two rows of four macros: global route clean, no overflow; WC / BC setup
       +337.9 / +637.1 ps, hold +75.2 / +42.3 ps; 17,711 cells, 504 pins, 57.1 % of 49,257
       µm²; 404 s, 872 MB to global route (``make pnr BUILD=reduced
       BLOCK=stf_lnk_mem_info_hi PNR_STAGE=grt``); detailed route not run
   * - ``stf_buf_bank``
     - 2026-12-20
     - RTL 95a290513a71, config 4bd63cdfb72a, netlist 8e88f115614b of ``make synth
       BUILD=reduced``
     - CTS groups of up to 16, core cut to four rows of four macros: global route clean,
       no overflow; WC / BC setup +27.0 / +602.9 ps, hold +247.0 / +121.6 ps; 28,079
       cells, 2,061 pins, 57.2 % of 81,938 µm²; 4,005 s, 1,569 MB to global route (``make
       pnr BUILD=reduced BLOCK=stf_buf_bank PNR_STAGE=grt``); detailed route not run
       (about 14 GB by the estimate of Detailed-route memory)
   * - ``stf_mcr_rc_tbl0``
     - 2026-12-21
     - RTL 434607273519 (this tree), config 674b622b1185, netlist 2869fffc7b1f (without source paths;
       5a08e57a45e5 whole) of ``make synth BUILD=reduced``
     - clean (CTS groups of up to 8), core cut to two rows of four macros: 0 unrouted, 0
       DRC; WC / BC setup +947.5 / +1,218.4 ps, hold +136.3 / +66.1 ps; 4,349 cells, 49
       pins, 32.0 % of 7,576 µm²; 538 s, 2,846 MB (``make pnr BUILD=reduced
       BLOCK=stf_mcr_rc_tbl0 PNR_MEM_MB=4000 PNR_MIN_FREE_MB=1500``)
   * - ``stf_mcr_rc_tbl1``
     - 2026-12-21
     - RTL 434607273519 (this tree), config 84e49fb54859, netlist 6cafdfc758c4 (without source paths;
       06725a6aa2c8 whole) of ``make synth BUILD=reduced``
     - clean (CTS groups of up to 8), core cut to two rows of four macros: 0 unrouted, 0
       DRC; WC / BC setup +947.5 / +1,218.4 ps, hold +136.3 / +66.1 ps; 4,349 cells, 49
       pins, 32.0 % of 7,576 µm²; 536 s, 2,797 MB (``make pnr BUILD=reduced
       BLOCK=stf_mcr_rc_tbl1 PNR_MEM_MB=4000 PNR_MIN_FREE_MB=1500``)
   * - ``stf_csr_ctr_eq0``
     - 2026-12-21
     - RTL 434607273519 (this tree), config adfd25dced4f, netlist 8d81bb4fd58b (without source paths;
       dc4b0a9d48c5 whole) of ``make synth BUILD=reduced``
     - clean: 0 unrouted, 0 DRC; WC / BC setup +907.4 / +1,417.8 ps, hold +68.3 / +18.6
       ps; 7,216 cells, 397 pins, 35.3 % of 4,534 µm²; 814 s, 3,042 MB (``make pnr
       BUILD=reduced BLOCK=stf_csr_ctr_eq0 PNR_MEM_MB=6500 PNR_MIN_FREE_MB=1500``)
   * - ``stf_mcr_glue``
     - 2026-12-21
     - RTL 95a290513a71, config 423fa2f60b88 (the abstracts' folder aside), glue netlist
       4bacf87343ec (``make synth BUILD=reduced``'s stf_mcr with ``u_out`` in it: 35,543
       cells, 13 macros, the two release tables as black boxes)
     - trials, not clean (Runs): on the tables' placement abstracts global route has no
       overflow (52,000 cells, 2,613 pins, 41.1 % of 79,046 µm², 1,847 MB), but their
       clock pin is the unbuffered clock net and the paths into them fail (WC setup −896.9
       ps, BC hold −1,545.5 ps); on their global-route abstracts clean to CTS (48,238
       cells, WC / BC setup +37.3 / +686.2 ps, hold +27.9 / +19.7 ps; global route not
       run); on the tables' clean final layouts the power grid fails (``PDN-0006``: the
       tables route on M7, where the glue's straps would reach their M6 pins) (``make pnr
       BUILD=reduced BLOCK=stf_mcr_glue PNR_STAGE=grt`` / ``=cts``)
   * - ``stf_mcr_out``
     - 2026-12-21
     - RTL 434607273519 (this tree), config 03e3bc5a0016, netlist 1eb7e64ad0c7
       (2ffa42ec101d without source paths) of ``make synth BUILD=reduced``
     - clean: 0 unrouted, 0 DRC; WC / BC setup +629.7 / +1,125.2 ps, hold +103.6 / +51.5
       ps; 7,405 cells, 179 pins, 52.2 % of 1,999 µm²; 1,246 s, 2,737 MB (``make pnr
       BUILD=reduced BLOCK=stf_mcr_out PNR_MEM_MB=3000 PNR_MIN_FREE_MB=1500``, detailed
       route resumed from global route)
   * - ``stf_csr_ctr_fq0``
     - 2026-12-21
     - RTL 434607273519 (this tree), config 8dcd2939ee27, netlist 6b6bb2ee0b7b
       (82f8025a0c10) of ``make synth BUILD=reduced``
     - clean: 0 unrouted, 0 DRC; WC / BC setup +853.7 / +1,381.4 ps, hold +76.0 / +26.6 ps;
       8,852 cells, 490 pins, 32.1 % of 6,156 µm²; 1,607 s, 3,815 MB (``make pnr
       BUILD=reduced BLOCK=stf_csr_ctr_fq0 PNR_MEM_MB=4500 PNR_MIN_FREE_MB=1500``, detailed
       route resumed from global route)
   * - ``stf_csr_ctr_fq1``
     - 2026-12-21
     - RTL 434607273519 (this tree), config 84b05efd9974, netlist 9fcc21f1f362
       (abd4f2a9e8d2) of ``make synth BUILD=reduced``
     - clean: 0 unrouted, 0 DRC; WC / BC setup +978.0 / +1,400.8 ps, hold +77.0 / +27.5 ps;
       8,867 cells, 490 pins, 32.3 % of 6,152 µm²; 1,705 s, 4,237 MB (``make pnr
       BUILD=reduced BLOCK=stf_csr_ctr_fq1 PNR_MEM_MB=4500 PNR_MIN_FREE_MB=1500``, detailed
       route resumed from global route)
   * - ``stf_csr_ctr_eq1``
     - 2026-12-21
     - RTL 434607273519 (this tree), config 43bb7fe020db, netlist 7d646b6981fd
       (08baea557736) of ``make synth BUILD=reduced``
     - clean, core at 30 %: 0 unrouted, 0 DRC; WC / BC setup +968.8 / +1,436.1 ps, hold
       +76.4 / +37.5 ps; 7,241 cells, 397 pins, 32.1 % of 4,981 µm²; 1,046 s, 5,601 MB
       (``make pnr BUILD=reduced BLOCK=stf_csr_ctr_eq1 PNR_MEM_MB=6000
       PNR_MIN_FREE_MB=1500``)
   * - ``stf_csr_pfc``
     - 2026-12-21
     - RTL 434607273519 (this tree), config ca80614730fb, netlist a8420c725cef
       (ea1febd96014) of ``make synth BUILD=reduced``
     - clean, core at 45 %: 0 unrouted, 0 DRC; WC / BC setup +946.5 / +1,337.2 ps, hold
       +72.4 / +35.1 ps; 9,426 cells, 333 pins, 47.8 % of 3,289 µm²; 1,198 s, 3,150 MB
       (``make pnr BUILD=reduced BLOCK=stf_csr_pfc PNR_MEM_MB=6000 PNR_MIN_FREE_MB=1500``,
       detailed route resumed from global route)
   * - ``stf_csr_cq``
     - 2026-12-21
     - RTL 434607273519 (this tree), config a72590deaf9f, netlist ab13dd4733c3
       (4e7e49f5ab63) of ``make synth BUILD=reduced``
     - clean: 0 unrouted, 0 DRC; WC / BC setup +299.7 / +1,051.5 ps, hold +76.5 / +20.0 ps;
       15,619 cells, 444 pins, 47.0 % of 6,370 µm²; 3,195 s, 4,984 MB (``make pnr
       BUILD=reduced BLOCK=stf_csr_cq PNR_MEM_MB=7000 PNR_MIN_FREE_MB=1500``, detailed
       route resumed from global route)
   * - ``stf_csr_sweep``
     - 2026-12-21
     - RTL 434607273519 (this tree), config 43b82b978df3, netlist 3431d1f71727
       (03e338a2c906) of ``make synth BUILD=reduced``
     - clean: 0 unrouted, 0 DRC; WC / BC setup +309.6 / +1,026.6 ps, hold +73.1 / +13.2 ps;
       18,159 cells, 501 pins, 51.8 % of 4,685 µm²; 3,132 s, 5,355 MB (``make pnr
       BUILD=reduced BLOCK=stf_csr_sweep PNR_MEM_MB=5900 PNR_MIN_FREE_MB=1500``, detailed
       route resumed from global route)
   * - ``stf_qm_cnt``
     - 2026-12-21
     - RTL 434607273519 (this tree), config 84f955418326, netlist cfd5688dcaf5 (without
       source paths) of ``make synth BUILD=reduced``
     - global route reached; stopped for time in detailed route's first pass, 5,587 MB
       (``make pnr BUILD=reduced BLOCK=stf_qm_cnt PNR_MEM_MB=8500 PNR_MIN_FREE_MB=1500``)

Each config hash is the block's own (Running; Runs maps the runs that recorded a hash of
the config files). The runs of 2026-12-21 had ``MALLOC_ARENA_MAX=2``, ``SYN_DIR=`` the folder of this tree's
``make synth BUILD=reduced`` and ``PNR_CORES=2`` beside the command shown. Netlist hashes are SHA-1 of the whole file as the run recorded it; ``make
pnr`` now records the hash without Yosys's source-path attributes (in brackets), which
differ between checkouts, so results from other checkouts than this tree's ``make synth``
cannot be matched by hash (the README's Layout table).
``stf_ing_p1`` is not run: its netlist differs from ``stf_ing_p0``'s in one connection.
``stf_rd_p1`` is run to global route only (clean: WC setup +448.3 ps, hold +93.5 / +21.5
ps, no overflow; config 98803cf322da, netlist 926d15472ffa; ``make pnr BUILD=reduced
BLOCK=stf_rd_p1 PNR_STAGE=grt``). ``stf_buf_xbar`` is not run.
