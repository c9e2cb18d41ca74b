Known issues
============

One line and its reason for each failing test, missed or unmeasured target and weakness
found. Tests listed as ``known`` in ``dv/tests/tests.list`` run in ``make test`` and are
reported without failing it. Detail is in the interface specification and the unit
contracts.

Failing tests
-------------

* ``mc_node_limit`` default (seed 11): a one-cycle replication stall (allowed and not seen
  at the ports: Lags, copy tests) moves the pair of frame 26241 from the model's test cycle
  31,398 to 31,399, when a completion has brought C[q] to 157 under a limit of 159 (319
  free nodes): the block takes the copy the model refuses; the model and the test assume
  no stall. The stall: ``stf_qm``'s copy ready low for a cycle (write rings near full).
* ``mc_node_limit`` mixed_b (seed 11): the copy of frame 3017 to queue 74 tested at cycle
  6,483 (no stall) sees 290 free packet entries in the block, 289 in the model (limit 144
  against C[q] 144, alpha 1/2): a reclaim walk started at 6,481 with the walker idle, so
  the entry came back at least a cycle before the model's release + 4; which of the
  packet's release cycle and the walk lag the model has wrong is not traced.
* ``soak`` mixed_a (fresh seed 140007): frame 1966 (queue 29, SOP at 60,082) refused
  ``DT_LIMIT`` by the model, U − Umin 128 against alpha 1/8 × SHFREE 1,016 = 127 with no
  reclaim excess possible, is sent by the block; which side is wrong is not traced.
* ``counter_read_forward`` default (seed 74): ``Q_ENQ_FRAMES[125]`` read at cycle 2,059 as 0
  where the model's window gives 1 … 36 frames (the model counts at enqueue, up to 64
  cycles after the read); which side is wrong is not traced.

Targets missed or not yet measured
----------------------------------

* Throughput at 129 B in the full mesh (``mesh_129``, default): ports 1 and 6 at 24.99 Gb/s
  while backlogged (399.98 Gb/s in all), from 4 wire-idle cycles each, all at the start
  (cycles 2,145 … 2,148 and 2,166 … 2,169): the port's first frame reaches the wire 1 … 4
  cycles past the 40-cycle latency target (stated for an idle block) while all 16 ports
  start at once; the check counts them as starvation, the ports run at 25.00 after it.
* 425 MHz, reduced build: ``make synth BUILD=reduced`` meets the clock before placement
  (+319.9 ps after ``repair_design``, no endpoint failing, none as synthesized) on the
  tree before the ``stf_adm`` slots and the queue-sharing rule in ``stf_csr``; not rerun
  since, so the fast corner and hold that its report now gives are not measured for the
  whole design.
* 425 MHz, default build: not timed as a whole (``make synth`` of the default build not run
  to the end on this tree). Units alone (``make synth-unit … BUILD=default``): ``stf_qm``
  +43.0 ps, short of the +150 ps margin (``stf_qm_llsum`` enqueue lane: slot lookup, count
  read, add and write-back in one cycle); the other reworked units +182.5 ps or more;
  ``stf_fcm`` and ``stf_rd`` not timed alone in the default build.
* Timing is before placement (``make synth``): no wire load, no clock tree; hold with an
  ideal clock only.
* Area, reduced build (``make synth BUILD=reduced``, the tree before the ``stf_adm`` slots):
  601,751 standard cells against 530,000. Over their budgets: ``stf_qm`` 178,494 (60 k; write rings 72 k and per-queue
  head state 59 k), ``stf_csr`` 105,552 (75 k; configuration registers, watermark compares
  per entry, accumulators), ``stf_adm`` 99,901 (80 k; a read mux and a write-back per
  update lane and entry), ``stf_sch`` 22,009 a pipe (20 k; the RATE/BURST register copy in
  flops, which the register window reads in the setup cycle).
* ``stf_adm`` alone (``make synth-unit UNIT=stf_adm BUILD=reduced``): 80,441 standard
  cells against 80,000 with HR and XOFF per lossless slot (the P table: a read mux and a
  write-back per update lane and entry); the default build not re-run with the slots
  (274,459 per PG below); second attempt, missed by 441 cells.
* Area, default build (``make synth-unit … BUILD=default``): ``stf_qm`` 459,738 (150 k),
  ``stf_adm`` 274,459 (200 k; HR and XOFF per PG), ``stf_csr`` 202,027 (100 k), ``stf_sch`` 56,956 a pipe
  (40 k); the sum of the units is about 1.28 M against 1,000,000 (``stf_fcm`` and
  ``stf_rd`` from ``make synth``'s unit step of the default build before the SECDED encoder
  change: 46,320 and 18,970 a pipe).
* Layout (``make pnr``): only ``stf_cng`` is clean on this tree; ``stf_ing_p0`` (first
  attempt) reached global route clean (0 overflow, WC setup +412.7 ps, hold +87.7 / +36.3
  ps at WC / BC) and ran out of its 7 GB cap in detailed route after 63 minutes;
  ``stf_ing_p1``, ``stf_sch_p*``, ``stf_fcm`` and the macro blocks were not run. ``stf_rd_p0`` (two
  attempts) reached global route clean (0 overflow, WC setup +461.0 ps, hold +85.6 /
  +20.1 ps at WC / BC) and ran out of its 7 GB cap at 80–90 % of detailed route's first
  pass: detailed route holds a quarter of the die's workers at once and this die needs
  more than 7 GB.
* Layout: more than 16 RAM macros a block in ``stf_csr`` (26) and ``stf_mcr`` (29 reduced,
  30 default; 16 of them the two release tables at 13 … 14 of 64 bits a row); they need
  packed rows or several layout blocks. The blocks of ``stf_buf`` and ``stf_lnk`` (at most
  16 macros each) are listed by ``make pnr`` but not run; ``stf_buf_xbar`` has 12,762
  port bits (a die of about 172 um a side with two pin layers).
* Fresh soak seeds on this tree: 15 a build on the plain benches, short of the 20 a build
  asked, for time (seeds 140000 … 140014, ``make soak N=20 SOAK_BASE=140000 TB_COV=0``
  stopped after 60 runs: 59 pass, mixed_a 140007 fails as listed above), run before the
  last change to the open admissions (no undo, no widening; that change was run on
  ``mc_overload``, ``port_en_timing``, ``mc_jumbo_reclaim``, ``mc_release_dt`` and
  ``smoke`` of the default build only); the coverage benches not run on fresh seeds.
* ``make formal``: the free-list properties are bounded (depth 18, three at 16, on a
  32-cell build whose initialization takes 9 cycles), too short for a freed cell to be
  allocated again; the k-induction invariants are written and hold in simulation, but the
  inductive step did not finish, so reuse is checked by the Verilator run only.
* ``make formal``: stf_qm order is bounded at depth 6 (deeper runs took over 11 minutes a
  step), too short for an entry to leave behind two others; long queues are checked by
  the Verilator run only.
* ``stf_qm_cnt`` does not elaborate below 256 cells: its sums (``CNT_W + 1`` bits) are
  narrower than a frame's delta (``CCNT_W + 3``), so the stf_qm formal build has 256.
* ``make formal``: stf_sch progress is bounded (depth 50, past its bound of 42) with two of
  each port's four queues loaded; the four-queue bound (110) is checked by the Verilator
  run only.
* Gate-level checks (``make gls``): built, not passed. ``gls-smoke`` (Verilator, test
  ``smoke``) did not finish verilating the 601,751-cell netlist (35 min, 5.96 GB, stopped
  for memory), so ``make gls`` fails; ``gls-reset`` (Icarus from X) passes.
* CI core time: ``.ci/run`` on a clean clone of this tree took 200.5 core-minutes without
  its mutants (benches 58.8 from a cold compiler cache, test runs 99.0, formal 27.6), with
  a layout and two synthesis runs beside it, and ``make mutants`` alone on the same
  clone 58.9 (copies built plain at ``-O0``): about 259 in all, over the 200 core-minute
  budget.
* ``make formal``: 603 s and 27.6 core-minutes inside ``.ci/run``, over its aim of 8 minutes
  and 25 core-minutes.
* Cover point ``c_stat_fwd_read`` (a register read of a counter entry written the cycle
  before, taken from the forward path): no test hits it; ``counter_read_forward``,
  written for it, fails (above); listed in ``dv/coverage/known_unhit``, which ``make
  coverage`` reports without failing.

Verification limits
-------------------

* Soak seeds mixed_a 123007, 123014, 123015, 123019 and reduced 123016 pass since the
  stimulus is drawn from generators seeded by +SEED alone (new frames, RECLAIM peaks 72 …
  125 of 128); their earlier failures (RECLAIM peaks past ``RECLAIM_ALLOW``, a
  ``DT_LIMIT`` frame admitted after a re-enable, ``o_pfc_xoff[0][1]`` low at about cycle
  40,700) were not traced and are not reproduced by this tree.
* The port drain's release is specified by its order and earliest cycle (Port drain), the
  waits after that not being seen at the ports; the model takes each drained frame's
  release from ``QDEPTH`` reads, checks that none comes before its earliest cycle (chained
  within its queue only: the order across a port's queues needs DWRR deficits the model
  does not keep), and keeps ``o_pfc_xoff`` of a PG exact until its first held frame's
  earliest release, between two bounds after it; admission during a drain is predicted up
  to the poll lag (the decisions the lag could turn are counted on each test's ``DRAIN``
  line).
* Multicast: the model takes the copy-test lags of nodes, C[q], packet entries and
  ``PORT_EN`` from the interface specification (Lags, copy tests; Egress, PORT_EN write);
  replication stalls and the reclaim walker's context and table-bank waits are not
  modelled, so packet-entry returns under walker backlog are not exact and the soak keeps
  multicast thresholds at alpha ≥ 2.
* Reclaim backlog above ``RECLAIM_ALLOW``: the walker's frees are not seen at the ports,
  so the model keeps RECLAIM between the fastest walker and none, narrowed by ``RECLAIM``
  reads; a SHFREE admission test the bounds leave open is taken as admitted and confirmed
  at egress (counted on each test's ``RECLAIM model`` line). A refusal by the block is not
  undone: the run fails on the next frame of that queue (the undo, ``rc_refuse``, wrongly
  refused a frame the block sent in ``mc_overload`` seed 4 ``+MC_BURST=5``, not traced, so
  it is not used), and open cells do not widen later tests. A packet with a copy drained
  by a port disable counts in the upper bound only; a WRED drop verdict on an open
  admission's queue is not resolved (the soak's profiles only mark). The lower bound
  lets the model's releases lead the block's by up to 2 cycles.
* Watchdog: the model drains a stormed queue at entry; XOFF and SHFREE during the drain
  are checked against bounds, and storm entry is exact only while the queue is not being
  served when its pause rises.
* The free-plus-in-use check has a margin (rollback rings, credits, frames in progress)
  and is held for 5,000 cycles after a port disable and off after a queue cut.
* The DWRR check at the top level uses windows of whole frames (bound 2 × (9,216 +
  largest quantum)); ``dwrr_shares`` keeps the specification's bound on its own traffic.
* The line-rate checks leave multicast copies out; the egress-lag check runs only in the
  permutation, mesh and incast tests. The work-gap bound (50) is a proposed figure.
* ``incast_line_rate`` runs at XOFF_TH 32 / XON_TH 16 so that ten pause episodes fit in
  650,000 cycles; the default thresholds are not run sustained.
* WRED and ECN: profile and seed write lags are not checked at the top level;
  ``wred_profile`` runs one seed per build.
* Shaper tests work expected bytes from the specification's bound; multicast shaping and
  rate changes under traffic are not tested.
* The reference model does not follow writes to the error counters (0x9400 … 0x94F8);
  only the unit testbenches write them.
* Statistics not checked at the top level: ``ECC_CORR64``, multicast-queue watermarks.
* ``qm_one_bank`` drives ``stf_qm`` from a model of its neighbours' timing; the write
  rings' 15-entry worst case is worked from the contract (``wq_bound.py``) and checked by
  simulation, not proved.
* ``make mutants``: ``m12`` and ``m15`` waived (timing only, within the stated bounds);
  ``m03`` proved equivalent by eqy with ``stf_fcm_bank`` and ``stf_fcm_own`` as black
  boxes; the control/data split of the draw is a rule on the line's text.
* The unit testbenches run on the default build only.
* ``watchdog_restore`` (reduced, seed 73) once saw ``o_pfc_xoff[1][4]`` low where the
  model had XOFF after a storm exit; not reproduced since, not explained.

Weaknesses
----------

* ``make formal`` limits each SymbiYosys task by wall-clock time (``timeout`` 1,800 s and
  600 s): run alone under a machine load average of 40 … 70, ten properties timed out and
  the target failed after 50 minutes (25.3 core-minutes), so CI fails on a loaded machine.

* ``stf_fcm``: one bitmap read-modify-write a bank a cycle, shared by frees and claims;
  steering moves allocation off a bank whose frees wait only when another bank is within
  4 free cells, so a bank's frees can still wait while it is allocated every cycle (up to
  137 cycles in the unit test's one-bank storm); free-port ready depends on the other
  ports' frees in the cycle.
* ``stf_qm`` write rings take 99.7 % of offered copies at two a cycle in ``qm_rate``
  (the per-bank queues they replaced took every copy); measured in one traffic mix.
* ``stf_mcr`` stalls replication when copy nodes run out instead of dropping copies; a
  copy completing during such a stall releases its packet at a lag the model does not
  predict.
* ``stf_cng`` CSR response path is combinational from request to response (port to port).
* The PFC watchdog drains one frame at a time a pipe. It times only the queues of the
  first two lossless TCs, so a lossless head left in another queue by the
  ``LOSSLESS_TC`` / ``TC_QMAP`` write window above is not watched (cover
  ``c_watched_untimed``, no test).
* A ``Q_CNT`` access waits for a cycle without an event on the queue's lanes; a pipe
  taking a frame fate every cycle holds ``PREADY`` low that long.
* ``cnt_a`` of lossless frames is carried but read by no unit.
* ECC events give the address of the lowest-bank error only.
* Drained multicast copies count in ``Q_DROP`` but not in ``DROP[13]``; ``len`` of a giant
  saturates at 16,383.
* The synthesis views assume a macro's output holds its last read while idle, and the
  ``fakeregfile`` read-during-write contract (old word); neither is in the platform's
  Liberty.
* The RAM tiling rule puts shallow arrays on deep macros (reduced ``stf_lnk`` macro
  outline 2.6 × larger) to keep the macro count down.
* The coverage build reads a few unit-internal signals by hierarchical name.
* Shapers: toggling a bucket between unlimited and a rate every few cycles can take its
  tokens below the ``a_tok_floor`` assertion's bound.
