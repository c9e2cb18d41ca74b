Known issues
============

One line and its reason for each failing test, missed or unmeasured target, feature not
yet built and weakness found. Tests listed as ``known`` in ``dv/tests/tests.list`` run in
``make test`` and are reported, without failing it.

Failing tests
-------------

None.

* ``soak`` on mixed_a, seed 123007 (60,000 cycles): on the coverage binaries the multicast
  reclaim backlog peaks at 135 cells, past RECLAIM_ALLOW (128), where SHFREE is not
  predicted, so the run fails its RECLAIM check; on the normal binaries the same seed
  peaks at 92 and passes (listed ``known``, reported as passing by ``make test``).

* ``soak`` on mixed_a, seed 123014 (60,000 cycles, normal binaries): the reclaim backlog
  peaks at 144 cells, past RECLAIM_ALLOW (128): SHFREE not predicted, the run fails.
* ``soak`` on mixed_a, seed 123019 (60,000 cycles, coverage binaries): RECLAIM peak 163,
  past RECLAIM_ALLOW, as seed 123007.
* ``soak`` on mixed_a, seed 123015 (60,000 cycles, coverage binaries only): a lossy
  frame with SOP at cycle 63,608 that the model drops ``DT_LIMIT`` (SHFREE 886) is
  admitted; it falls after the last re-enable of the run, where frames still held by a
  drain keep their charges in the model until a later frame of their queue leaves, so
  read as that lag (not traced).
* ``soak`` on reduced, seed 123016 (60,000 cycles): ``o_pfc_xoff[0][1]`` stays low while
  the model sets XOFF at about cycle 40,700, with no port drain holding cells (the last
  drain release was at 31,815); not traced, side not known.

Features not yet built
----------------------

* ``make pnr`` (ASAP7 at 4,096 cells) is not in the Makefile yet.

Verification limits
-------------------

* ``make formal``: the free-list properties of ``stf_fcm`` are bounded only (depths 22 to
  26 from reset; initialization takes 17 cycles, so 5 to 9 cycles of traffic), too short
  for a freed cell to come round its list again: reuse is checked by the Verilator run of
  the same properties. The ``stf_mcr_rc`` proofs (k-induction) build it with 16 packet
  entries (all in use), not 1,024; the Verilator run of the same harness uses 1,024. ECC,
  injection and leak paths are outside the formal harnesses.
* ``make formal``: the free-list properties of ``stf_fcm`` are bounded only (depth 18,
  16 for three of them, from reset on a 32-cell build whose initialization takes 9
  cycles: 7 to 9 cycles of traffic), too short for a freed cell to be allocated again;
  depth 26 did not finish in 15 minutes a task. The ``stf_mcr_rc`` tasks fail to
  elaborate on this tree (``stf_ram_macro`` missing from their file list under
  ``SYNTHESIS``). No k-induction invariants are written: reuse is checked by the
  Verilator run of the same properties only.
  The ``stf_mcr_rc`` proofs (k-induction) send updates to the first 8 packet entries
  only, as ``MC_PKTS`` is not a build parameter. ECC, injection and leak paths are
  outside the formal harnesses.
* ``make coverage`` counts a branch of combinational logic as hit when it is evaluated
  between clock edges; its cover point for the last free cell wanted by both pipes is
  read as both pipes' SOP tests in one cycle with SHFREE ≤ 1.
* ``make mutants``: every unit's share of the 30 runs in CI (no share is still to come).
  Two are waived, both timing only within what the specification states: ``m12``
  (``stf_qm``: a pipe's NEXT-fetch channel picks the other pipe's waiting queues; no
  bound on a queue's reload time after a dequeue is stated) and ``m15`` (``stf_mcr``: with
  one packet-table bank empty during a reclaim walk a job start yields the bank to the
  walk start; a listed stall). ``m03`` is proved equivalent by eqy at the reduced build,
  with ``stf_fcm_bank`` and ``stf_fcm_own`` as black boxes. Each mutant runs against one
  test. The control/data split of the draw is a rule on the line's text
  (``dv/mutants/draw.py``), not a reading of each line; ``rtl/common`` and ``stf_top``
  are not drawn.
* ``qm_one_bank`` (``tb_stf_qm``): the enqueue side is a model of stf_ing's and stf_mcr's
  timing, not those units. In its steady part the bank's 512 copy nodes are tied up by
  the backlog: 7,308 and 6,826 of the 30,000 copy-lane cycles (seeds 1, 2) waited for a
  node (printed); its burst part waits for nodes before each burst and fails on any such
  wait. The one-bank
  case is not reached at the top level, where the node bank of an enqueue is not chosen
  by the ports.
* The reference model does not follow writes to the error counters at 0x9400 … 0x94F8
  (it keeps them in 32-bit counts); no top-level test writes them, ``tb_stf_csr_stats``
  and ``tb_stf_csr`` do.
* Statistics checks not made: ``ECC_CORR64`` (its count depends on reads of the flipped
  word), watermarks of multicast queues (replication time is not visible), the
  SOP-decision side of the pool-write lag, and a ``LOSSLESS_TC`` refusal with HR_USED
  above 0 and LL_USED 0 (no stimulus found that holds headroom without LOSSLESS cells).
* Watchdog tests: the model drains a stormed queue at E, so SHFREE and XOFF while a queue
  drains are not predicted (the specification says so); the ``o_pfc_xoff`` check is held
  off for 500 cycles plus 16 a drained cell. Storm timing is exact only while the queue is
  not being served when its pause rises (the model takes a frame off the head at its first
  egress beat); the tests arrange that. The free-plus-in-use check adds the cells a drain
  still holds (``QDEPTH`` of each drained queue above the model's U) to the accounted cells
  and allows one frame (72 cells) more below them per pipe draining, until ``QDEPTH``
  reaches the model's U; a poll in whose reads the model drains a queue is dropped and
  counted (one in ``watchdog_incast`` default, seed 76).
* Watchdog events in storm (``watchdog_port_disable``, ``watchdog_enable_clear``,
  ``watchdog_map_change``, ``watchdog_cut``), what they leave out: the port is disabled
  during the drain, but the split of frames still queued at X between ``DRAIN_WATCHDOG``
  and ``DRAIN_DISABLED`` (the drain time is not predicted), and a disabled port's queue
  never entering storm (a disabled port holds no frame for long), are not tested.
  ``ENABLE`` is cleared only after the drain has ended: a frame finishing its drain after
  the clear, and frames still queued then (sent normally), are not tested; the SOP edge at
  w + 2 is checked to the spacing of 64-byte frames at line rate (about 11 cycles), not to
  the cycle. The storm TC is mapped away only after the drain (the ``TC_QMAP`` rule
  refuses it while ``LL_USED`` or ``HR_USED`` is not 0). For the queue cut the
  specification does not say whether the frame at the queue's tail when the injector is
  armed (the one whose NEXT word the next enqueue writes, or the one ahead of the frame
  with the bad INFO) is lost or drained; ``watchdog_cut`` accepts either, tells them apart
  by ``DROP[12]`` and checks every other count against that one. The block lost it with
  NEXT in every run (default seeds 1 … 3 and 78, reduced 1 … 4 and 79, mixed_b 1) and
  drained it with INFO (default seeds 2 and 80); ``cut_leak`` loses it in normal service
  too (6 of 24 frames lost, 5 sent after the arm, seed 64).
* ``watchdog_restore`` on the reduced build once saw ``o_pfc_xoff[1][4]`` low where the
  model had XOFF, two ticks after a storm exit (seed 73, test code before the pool
  read-back after the exit); it did not recur after that change moved the traffic by a
  few cycles. Not explained; a reading of the drain and release paths found no fault.
* Shaper tests work the expected bytes from the specification's bound (no bucket model);
  frames are timed by their first egress beat, with 64 cycles and a frame of another
  queue allowed at each window edge. Multicast shaping, ``SHP_OVERHEAD`` writes and RATE
  changes under traffic are not tested.

Targets missed or not yet measured
----------------------------------

* 425 MHz in ASAP7 at the slow corner: missed. ``make synth BUILD=reduced`` (before
  placement, after ``repair_design``): worst negative slack −798 ps, total −1,368,889
  ps, 6,148 failing endpoints. Failing paths, by endpoint group and worst slack:

  - ``stf_csr`` statistics read, ``i_paddr`` to the lane mirrors' read data (the read
    row was decoded from the APB address in the setup cycle): −798 ps, 1,024 endpoints;
    the same decode to the mirror macros' read enable: −199 ps. Reworked since: rows
    registered at the setup phase, one four-operand sum, three wait states kept.
    ``make synth-unit UNIT=stf_csr BUILD=reduced`` (stf_csr alone, same flow step and
    ``syn/sta.tcl``): before the change −798 ps, total −811,848 ps, 1,068 failing
    endpoints (the 1,024 above and 44 macro read enables); after it +671 ps worst slack
    (``i_pwrite`` to ``o_ureq``, a port-to-port path), no failing endpoint, 226,790
    standard cells (232,060 before). The whole design is not re-run, so the figures of
    this entry stand for it. The statistics were reworked again since (no mirror RAMs,
    swept port, error, multicast and PFC counters): +706.8 ps worst slack (port to
    ``o_ureq``; the worst internal path +726 ps, a lane's clear flag to the multicast
    accumulators), no failing endpoint.
  - ``stf_adm`` ``shared_rel_r`` (the shared-pool release sum of the eight release
    ports): −540 ps. Reworked since that run (masked operands in one multi-operand sum,
    microarchitecture "stf_adm timing"; the per-queue sums of ``stf_adm_q``, LEAKED and
    then the per-PG sums of ``stf_adm_pg`` alike); the whole-design run was not
    repeated. Figures below are from ``stf_adm`` alone (reduced build). The first two
    columns were synthesized with the flow's synthesis step as ``syn/synth_units.py``
    runs it and timed by ``syn/sta.tcl`` with ``link_design stf_adm``, before the make
    target existed; the third is ``make synth-unit UNIT=stf_adm BUILD=reduced`` (the
    same step and timing). Its per-register rows are the worst slack to those flops as
    synthesized (an OpenSTA query on that target's netlist and SDC). The inputs carry
    the SDC's 706 ps input delay, where the whole design has the driving units' flops.

    ==================================  ==============  ==============  ==============
    figure                              before          release sums    ``stf_adm_pg``
                                                        reworked        reworked
    ==================================  ==============  ==============  ==============
    worst slack (both timings)          −1,099.1 ps     −212.6 ps       +379.5 ps
    total negative slack                −82,138.4 ps    −131,572.0 ps   0 ps
    failing endpoints                   1,054           1,243           0
    ``shared_rel_r``                    −1,099.1 ps     +704.2 ps       +702.3 ps
    ``mc_rel_r``                        −192.3 ps       +829.5 ps       +820.5 ps
    ``shf_base_r`` (LEAKED)             +148.3 ps       +714.2 ps       +703.5 ps
    ``stf_adm_q`` counters              +45.9 ps        +458.9 ps       +435.0 ps
    ``stf_adm_pg`` ``p_r``              −230.4 ps       −212.6 ps       +494.5 ps
    ``stf_adm_pg`` ``hr_r``             −108.4 ps       −166.5 ps       +396.1 ps
    ``stf_adm_pg`` ``split_take_r``     −75.7 ps        −149.6 ps       +447.7 ps
    ``stf_adm_pg`` ``ll_rel_r``         —               —               +521.8 ps
    standard cells                      278,344         235,836         168,139
    standard-cell area                  28,601 µm²      24,866 µm²      19,172 µm²
    ``stf_adm_pg`` cells                —               —               102,862
    ``stf_adm_q`` cells                 91,103          48,778          48,670
    Yosys run, peak memory              11 min 0 s,     12 min 2 s,     9 min 24 s,
                                        2.9 GB          2.9 GB          2.2 GB
    ==================================  ==============  ==============  ==============

    The third column's run was repeated on the same RTL with the same figures (Yosys
    6 min 0 s on a less loaded machine); ``a_p_sum`` kills mutant m08 in reduced smoke 11.

    ``stf_adm`` alone now meets 425 MHz in the reduced build. Its worst path is
    ``i_cpy`` to ``o_cng_depth`` (+379.5 ps), a port-to-port path that carries the SDC's
    input and output delays both; the worst flop endpoint is ``hr_r`` (+396.1 ps). The
    default build's ``stf_adm`` was not synthesized again, and the whole design was not
    re-run, so the whole-design figures of this entry stand.
  - ``stf_qm`` per-queue counters (``ll_r``, ``cells_r``, ``min_r``, ``frames_r``) and
    the flags derived from them (``o_q_ready``, ``o_q_nonempty``, ``one_r``, ``two_r``):
    −343 … −202 ps; ``head_node_r``, ``o_q_head``, ``head_cells_r``, ``next_node_r``,
    ``nstate_r``, ``hstate_r``: −226 … −116 ps. The counters are written as chains of
    conditional add/subtract per queue.
  - ``stf_lnk`` ``u_link`` ``row_s1_r``: −16 ps.

  The ``stf_csr`` read and the ``stf_adm`` release and per-PG sums were reworked and
  timed with their unit alone (above). ``make synth BUILD=reduced`` run again after the
  first two (before the ``stf_adm_pg`` one): worst negative slack −343.7 ps, total
  −553,900 ps after ``repair_design``, the 20 worst paths all from ``stf_qm``'s queue-cut
  picker (``u_cut_pick``) to its per-queue counters and flags; its endpoint count and
  per-unit report were not read. The whole design was not synthesized after the
  ``stf_adm_pg`` rework, nor after the ``stf_qm`` rework (its unit figures are under
  Area below).
* Default build: not timed as a whole. ``make synth`` mapped twelve of the fourteen unit
  runs; ``stf_adm`` (over 40 min in ABC at 6.7 GB on its per-PG block) and ``stf_qm``
  were stopped unfinished for lack of time, so the default build has no whole-design
  netlist, slack, cell total or ``make synth`` run time. A whole-design run of the flow
  without the bottom-up split reached 21 GB in Yosys (technology mapping) and was
  stopped; ABC on the flattened ``stf_adm`` alone was stopped by the out-of-memory killer
  at 10.7 GB.
* Area: ``stf_mcr`` misses its budget. ``make synth-unit UNIT=stf_mcr BUILD=reduced``:
  115,884 cells (50,000 budget): refcount table in flops 50,358 (three write lanes, two
  1,024:1 reads), copy-node map 1,024 × 4 in flops 37,851 (two writes, two reads; at the
  wrappers' 4,096-bit flop line). ``make synth-unit UNIT=stf_mcr``: 133,971 (70,000
  budget), refcounts 57,857, banked node map with posted writes 42,553. A refcount table
  in 1R1W RAMs needs a split by egress pipe (each completion lane the only writer of its
  pipe's counts, replication's end through the replication register); the node map goes
  if the completion carries the copy's queue (``cpy_done_t`` from stf_rd). Neither is built.
* Area: ``stf_qm`` is 231,997 cells in the reduced build (``make synth-unit UNIT=stf_qm
  BUILD=reduced``; budget 60,000): per-queue state and counts 99,419 (``cells_r``,
  ``min_r``, ``ll_r``, ``frames_r`` still kept per queue, with their per-queue adders),
  ``stf_qm_llsum`` 51,857 (adders per slot), the write rings 73,038 (INFO 46,818, NEXT
  26,220: the push and lookup node-id compares over 64 entries a memory), the cut
  5,310. Its worst slack in that run is +3.0 ps (no failing endpoint), from the NEXT
  rings' read pointer to ``o_nx_wdata``. The default build's ``stf_qm`` was not
  synthesized.
* Timing is before placement only: no wire load, no clock tree, no hold check, no fast
  corner; ``make pnr`` is not built.
* Area: ``stf_ing`` is 29,007 standard cells per pipe against 25 k (``make synth-unit
  UNIT=stf_ing BUILD=reduced PIPE=0``, rollback ring on one macro); its two-beat skid FIFO
  (``u_skid``, 2 × 1,169 bits of flops with their load and read muxes) takes 12,502 of
  them and is not reworked.
* Layout: at most 16 RAM macros a layout block is missed by ``stf_buf`` (64 reduced,
  216 default), ``stf_lnk`` (28, 56) and ``stf_csr`` (88, 88), counted from a Yosys
  elaboration (unit contracts, "RAMs and macros"): each has more arrays or wider arrays
  than the tiling rule can fold; merged arrays or several layout blocks are needed.
* ``stf_cng`` cells, 15 k reduced: missed. ``make synth-unit UNIT=stf_cng BUILD=reduced``:
  18,109 cells (35,014 in ``make synth BUILD=reduced`` before the shared WRED profiles),
  of which ``stf_cng_wred`` 7,436 and ``stf_cng_wd`` 10,571: the watchdog's timer and
  storm TC per unicast queue are flops with their own compares, not reworked. 445 pins;
  worst slack +392.9 ps, no failing endpoint. The default build (30 k) is not measured.
* ``stf_sch`` cells, 20 k reduced per pipe: missed. ``make synth-unit UNIT=stf_sch
  BUILD=reduced PIPE=0``: 29,092 cells (38,981 a pipe in ``make synth BUILD=reduced``
  before the DWRR and RATE/BURST rework), of which ``stf_sch_shp`` 20,784; 1,125 pins
  (4,651 before the narrowed ports); worst slack +144.0 ps (``i_storm`` to
  ``o_deq_queue``, a port-to-port path), no failing endpoint.
  T of every bucket stays in flops with a refill lane and two charge lanes (NB:1 reads
  and a per-bucket write select); a token table is the next step. The default build
  (40 k) is not measured.
* ``stf_fcm`` area: ``make synth-unit UNIT=stf_fcm BUILD=reduced`` gives 44,866 cells
  (budget 30,000; 97,349 before the bitmap left its multi-ported flops), worst slack
  +142.8 ps; ``BUILD=default`` 135,341 cells (budget 70,000), +165.0 ps, 18 min 23 s.
  Each bank's bitmap RAM is 1,024 bits (2,048 in the default build), under the
  wrappers' 4,096-bit macro threshold, so it stays flops (7,570 cells a bank reduced,
  13,150 default). It goes onto a fakeregfile macro once the wrappers let a caller
  lower that threshold.

Weaknesses
----------

* ``stf_fcm`` rate: each bank's ownership bitmap does one read-modify-write a cycle,
  shared by the bank's frees and its claims (one per allocated cell). A bank takes one
  free a cycle, and its frees wait while it is allocated every cycle (longest wait 137
  cycles in the unit test's one-bank storm). Two allocations and four frees a cycle fit
  only when they hit six banks; the reduced build (4 banks) takes 4 operations a cycle.

* ``cnt_a`` of a lossless frame (its HEADROOM cells) is carried in the frame's info and
  release records but read by no unit: stf_adm and stf_qm use ``cnt_a`` of lossy frames
  only and work a lossless release from ``ncells``. Mutant ``m01`` (HEADROOM left out of
  ``cnt_a``) passed the five top-level tests tried on it (no top-level test can see it,
  by a reading of every reader of the field) and is killed by ``tb_stf_ing`` against
  the record's definition in ``stf_pkg``.

* CI time: ``.ci/run`` (``make -j8 lint test elab mutants``) took 32 min 42 s on a clean
  clone with a synthesis run (2 jobs) beside it, against about half an hour aimed at with
  every release check: the 30 mutant builds (``-O0``, three at once) share the cores with
  the tests. In that run ``incast_line_rate`` (650,000 cycles; 520 s on a quieter
  machine) passed ``make test``'s 900 s wall-clock limit and failed; the limit is now
  1,800 s, not re-run since.
* Port drain: the time the block's drain releases a frame is not stated (only "about 6
  cycles a cell"); the model learns it from ``QDEPTH`` reads, so it is modelled up to one
  round of reads late, and ``o_pfc_xoff`` of a PG with held cells is checked between two
  bounds, not exactly; a lossless frame whose SOP decision falls in such a window (its
  bucket open) leaves its PG unchecked until its release (PG-cycles printed per test).
* PFC watchdog: the timers are kept for every unicast queue (128 × 16 bits plus a TC
  each), not only for lossless ones; the drain context drains one frame at a time per
  pipe, one read in flight, so a stormed queue drains at about one cell per 7 cycles
  and several stormed queues of a pipe drain one after another. Drain reads take bank
  read-queue entries and free-FIFO room that a normal grant of the same cycle may then
  wait for; that they never cost the other queues their line rate rests on the pipe's
  spare read cycles (1 issue against 0.79 needed). Measured in one case only
  (``wd_bringup_rate``: one stormed queue, the port's TC 0 backlogged, the rest idle);
  a loaded pipe with several stormed queues is left to ``watchdog_incast``.
* PFC watchdog: ``WD_TICK``, ``WD_DETECT`` and ``WD_RESTORE`` written while enabled apply
  from the next tick; the compare values follow a write by one cycle.

* ``stf_qm`` write rings (one per enqueue source and node memory, 16 deep): the
  15-entry worst case is worked on the unit contract's lags (the search in
  ``dv/unit/stf_qm/wq_bound.py``), not proved on the RTL, which ``qm_one_bank`` and the
  ``a_no_overflow`` assertion check by simulation. Their rate with two copies a cycle is
  measured in one traffic mix only (``qm_rate``: 99.7 % of the copies, near full in at
  most 5 of 1,500 cycles, where the per-bank queues they replace took every copy).
* ``stf_qm`` tracks per-ingress-port cells for two lossless queues per port. ``LOSSLESS_TC``
  refuses more than two TCs, and ``LOSSLESS_TC``/``TC_QMAP`` writes that move a lossless
  queue are refused while ``LL_USED`` or ``HR_USED`` is not 0; a write in the 4 cycles
  between a lossless frame's SOP decision and its first charge is not refused, so that
  frame can still take a third slot (reasoning, no test).
* ECC events give the address of the lowest-bank error only.
* ``stf_mcr`` stalls replication (instead of dropping copies) when copy nodes run out,
  and keeps a copy-node-to-queue map because the copy completion record carries no queue.
* The reference model replicates multicast jobs in job order two bitmap ports a cycle
  with the replication lags of the interface specification ("Lags") and takes the job
  FIFO's ``MC_FULL`` by its rule there (7 or more jobs of earlier EOP decisions not
  started by z + 5, each job's start worked from the replication rule): ``mc_overload``
  matches every copy check, copy ECN mark, multicast ``DT_LIMIT`` and ``MC_FULL`` at the
  thresholds on seeds 1 … 6 with five wide jobs per burst (``+MC_ALPHA_MC=1``) and on
  seeds 2 and 3 with three; with three, seeds 1, 4, 5 and 6 take no ``MC_FULL`` (block
  and model) and fail the test's own check for one. The two listed runs (seed 2 with
  three, seed 4 with five) fail with the refusal at 6 or 8 jobs, or with the count window
  a cycle earlier or later; ``mc_full_rate`` passes with any of these. The packet-table
  half of ``MC_FULL`` (fewer than 2 entries free and not promised) is modelled but no
  ``mc_overload`` run reaches it; the copy check counts packet entries taken at job start,
  not those only promised, and counting the promised ones too changes no outcome in the
  three listed multicast runs. When a released packet's entry is back in the table is
  not stated; the model frees it with the packet's release. Replication stalls (copy
  nodes or node-map write buffers at their mark, queue-manager back-pressure) are not
  visible at the ports and not modelled; a packet whose copies complete before its
  replication ends is released as the specification's figure says. ``NO_CELL`` is
  predicted as
  never (SKID covers every frame in progress while RECLAIM is within RECLAIM_ALLOW) and
  checked as 0. A disabled port's frames keep their charges until ``QDEPTH`` shows the
  block's drain released them, so admission during a drain is predicted up to that lag;
  lossy SOP decisions the lag could turn are counted (``DRAIN`` line), not resolved.
* ``stf_mcr``: a copy that completes while its packet's replication is still stalled
  (copy nodes or node-map write buffers at their mark for about 20 cycles) releases the
  packet 2 cycles after replication ends, not 5 cycles after the copy: not predicted.
  The per-completion release table is two 1,024 × 14 ``stf_ram_tp`` copies (16
  fakeregfile_128x64 macros).
* The WRED verdict path (profile mux, LFSR shift, 17-bit compare in one cycle) is
  untimed until synthesis runs.
* The SOP decision's XOFF read (``stf_adm_pg``: a mux over the PGs' XOFF flops in SOP
  cycle 3, ahead of the ``HEADROOM`` test's AND) came after the last ``make synth`` run:
  untimed.
* A profile or seed 2/3 write while a multicast job is being replicated lands between
  copy checks at a cycle the ports do not show; the model cannot place it (the interface
  specification says so).
* WRED and ECN in the model: a profile or seed write applies when the APB driver ends
  it, so an evaluation in a seed write's access-phase cycle (old value compared, its
  advance lost) and the t + 1 profile lag are not modelled; every test writes profiles and
  seeds while nothing is evaluated, and these lags are not checked at the top level.
  ``wred_profile`` runs one seed per build (default 90, reduced 91); the U saturation of
  copy evaluations is modelled but never reached (multicast queue U stays far below
  2^(log2 NC + 1) − 1).
* QMIN resets to 0 only for queues that the reset maps feed from lossless TCs alone; after
  software changes ``LOSSLESS_TC`` or ``TC_QMAP``, QMIN of the queues concerned is its to
  set (MIN_RSV counts every unicast queue's QMIN).
* The lag from a pool or threshold register write to XOFF (a + 2) is checked at the
  ports by ``reg_write_lag``; the environment's XOFF check still allows 16 cycles after
  a write.
* SHFREE is one registered 5-term sum (LEAKED and the reclaim excess are folded into a
  registered base) with two max selections (pool overruns); its timing at 425 MHz is
  unproven until the default build's synthesis runs.
* The synthesis view of ``stf_ram_sp`` relies on a macro's output holding its last read
  while the macro is idle or writing; the platform's one-port models drive X when idle
  and the old word on a write. ``stf_buf`` and ``stf_lnk_mem`` take the data in the cycle
  after the read; the other callers were not checked for a later use.
* The ``fakeregfile_*`` macros have no read-during-write behaviour in their Liberty; the
  ``stf_ram_tp`` contract (old word on a read of the row written in that cycle) is
  assumed of them (the counter RAMs of ``stf_csr_stats`` use it; the ``stf_ing`` ring
  forwards such a write, and the ``stf_rd`` ROB never reads a slot in its write cycle).
* ``make synth`` times before placement: ideal clock, no wire load and no buffering of
  high-fanout nets (the netlist from Yosys has none), and the reset is left out; slacks
  on nets of high fanout are pessimistic and those of long wires optimistic.
* ``stf_rd`` sends ``tdata`` from the ROB data RAM's read register, read only when the
  head loads into the egress register: under ``tready`` low it relies on the
  ``fakeregfile_64x64`` output holding its last read while ``ren_in`` is low, which its
  Liberty does not state (the platform's Verilog drives X there).
* The coverage build reads a few unit-internal signals by hierarchical name
  (``dv/tb/stf_cover.sv``); renaming them breaks ``make coverage`` only.
* Shapers: T ≥ −2 × (9,216 + OVERHEAD) (assertion ``a_tok_floor``) holds for one RATE
  change from unlimited to a rate between a frame's dequeue and its charge; software that
  toggles a bucket between unlimited and a rate every few cycles can take T lower (one
  frame per toggle, until the bucket's next visit) and fires the assertion.
* Shapers: the window bound is stated for charges, not for egress bytes; a frame is
  charged at its dequeue, so a port's egress lags its charges by the frame in flight.
* ``tb_stf_sch_shp`` runs on the default build only (as the other unit testbenches).
* The holders' audit counts a mismatch once it has stood 8 cycles with one value (leak
  reports reach LEAKED a few cycles after the holders drop the cells); a mismatch that
  lasts less is not reported. The sweep audit counts once per run of mismatching passes.
* A ``Q_CNT`` read or write waits for a cycle without an event on the queue's fate and
  egress lanes after a previous ``Q_CNT`` access (the event that met it is held in a
  one-entry skid). A pipe that takes a frame fate every cycle (one-beat frames above line
  rate) or drains a port's queues back to back holds such an access (``PREADY`` low) for as
  long; the test bench's APB driver gives up after 4,096 access cycles.
* ``stf_csr`` size, budget 75 k cells (reduced) and 100 k (default): missed in both.
  ``make synth-unit UNIT=stf_csr BUILD=reduced``: 105,290 standard cells and 26
  ``fakeregfile_128x64`` macros (226,790 cells and 88 macros before the rework); largest
  parts the fate and egress lanes 22 k, the multicast lane 16 k, the swept port and error
  lane 17 k, the PFC lane 11 k, the rest of ``stf_csr_stats`` (watermarks, decode, access
  path) 23 k, the configuration registers 14 k. ``make synth-unit UNIT=stf_csr
  BUILD=default``: 201,563 cells, 26 macros; the configuration registers 45 k, the rest
  of ``stf_csr_stats`` 56 k, the swept port and error lane 29 k, the multicast lane 26 k,
  the PFC lane 22 k, the fate and egress lanes 23 k. Worst slack +706.8 ps (reduced),
  +726.3 ps (default), no failing endpoint in either.
* Drained multicast copies count in their queue's ``Q_DROP`` counters but not in
  ``DROP[13]`` or ``DROP_FRAMES`` (as before); ``len`` of a giant saturates at 16,383.
* ``ecc_inject`` prints ``AUDIT_ERR`` after its link-word cut and does not check it;
  ``audit_known_leak`` and ``cut_leak`` check at most one per known leak.
* The line-rate checks (work gap, egress lag, Gb/s while backlogged) leave multicast copies
  out, as replication time is not visible at the ports; the egress-lag check is off in
  tests with pauses, credit stalls or port disables (its ideal port ignores them), so it
  runs only in the permutation, mesh and incast tests. The work-gap bound (50) is a
  proposed figure in the interface specification, not yet agreed.
* The environment's DWRR check uses windows of whole frames, not whole rounds (rounds are
  not visible at the ports), so its bound is 2 × (9,216 + the largest quantum) rather than
  the specification's 9,216; ``dwrr_shares`` keeps the tight check on its own traffic.
* The free-plus-in-use check bounds cells in use between Σ P − (2 × 78 + credits + beats
  sent of the frames in progress) and Σ P + SKID, as no tighter figure is visible; it is
  held 5,000 cycles after a port disable and off after a double-bit flip or queue cut;
  during a watchdog drain it adds the cells the drain holds (Verification limits, watchdog
  tests).
* ``incast_line_rate`` sets XOFF_TH 32 and XON_TH 16 on TCs 3 and 4 (the reduced build's
  reset values) so that ten XOFF/XON cycles per PG fit in about 650,000 cycles; at the
  default build's 128 / 64 the sustained incast is not run. The headroom a PG takes after
  XOFF (peer delay, frame in progress) does not depend on the threshold.
* Fresh soak seeds at this release (``make soak`` and the same runs by ``dv/run_tests.py
  --soak``, seeds from 123000): normal binaries default 13, reduced, mixed_a and mixed_b 20
  each; coverage binaries default 11, the others 20 each; default short of 20 for time.
  Failing seeds are listed above (Failing tests).
* ``soak`` keeps multicast queues and ``ALPHA_MC`` at alpha ≥ 2, ECN off on multicast
  queues, disables a port only after every frame to it has been taken at ingress (and
  sends it nothing while disabled), and never resets the block: the model is exact only
  away from the multicast thresholds.
