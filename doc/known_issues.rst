Known issues
============

One line and its reason for each failing test, missed or unmeasured target and weakness
found. Tests listed as ``known`` in ``dv/tests/tests.list`` run in ``make test`` and are
reported without failing it. Detail is in the interface specification and the unit
contracts.

Failing tests
-------------

* ``mc_node_limit`` default (seed 11): about 100 cycles into the storm the block takes a
  64-byte job that the model refuses ``MC_FULL`` with 8 jobs waiting by the stated job
  starts; read as replication stalls (copy-node map writes, not seen at the ports) in this
  ``stf_mcr``; passes on reduced and on this tree with the reworked ``stf_mcr`` (node map
  removed) merged.
* ``mc_node_limit`` mixed_b (seed 11): a copy the model refuses at the packet-entry limit
  (C[q] 145, alpha 1/2, 291 entries free) is taken by the block, which saw an entry back
  sooner than the model's walk start (release + 4, one walk a cycle); walker contexts
  and table banks are not modelled; not traced.
* ``port_en_timing`` default (seed 13): about cycle 46,650 a frame of port 1 queue 10
  leaves ahead of the model's head (a frame taken 240 cycles before), with writes every
  100 … 300 cycles re-enabling the port while its drain still runs; read as the model's
  drain and re-enable order (release time not stated), not traced.
* ``port_en_timing`` reduced (seed 13): no copy test of the changed port fell at w + 1 in
  300 writes (3 at w + 2, first beats at w − 1 and w seen), so its own edge check fails;
  every fate matches the model; not traced why w + 1 is missed.
* ``mc_overload`` default seed 2: with the stimulus drawn from generators seeded by +SEED
  alone, 730 of its 889 multicast frames drop ``DT_LIMIT`` at SOP and the job FIFO never
  fills, so its own check (at least one ``MC_FULL`` by the job FIFO) fails; every frame,
  copy and counter matches the model (seed 4 passes).
* ``watchdog_xoff_exit`` default and reduced (seed 15): the third storm entry comes one tick
  (100 cycles) after the model's E, neither lane of the model predicting it; the first two
  entries and exits and ``o_pfc_xoff`` through both exits match; not traced.

Targets missed or not yet measured
----------------------------------

* Throughput at 129 B in the full mesh (``mesh_129``, default): one port 24.99 Gb/s while
  backlogged (399.98 Gb/s in all), the other 15 at 25.00; not traced (the permutation at
  129 B, ``unicast_129``, gives 25.00 on every port since the stimulus is drawn from
  +SEED alone, worst work gap 25).
* 425 MHz, reduced build: ``make synth BUILD=reduced`` meets the clock before placement
  (+319.9 ps after ``repair_design``, no endpoint failing, none as synthesized), but the
  fast corner and hold are not reported for the whole design.
* 425 MHz, default build: not timed as a whole (``make synth`` of the default build not run
  to the end on this tree). Units alone (``make synth-unit … BUILD=default``): ``stf_qm``
  +43.0 ps, short of the +150 ps margin (``stf_qm_llsum`` enqueue lane: slot lookup, count
  read, add and write-back in one cycle); the other reworked units +182.5 ps or more;
  ``stf_fcm`` and ``stf_rd`` not timed alone in the default build.
* Timing is before placement (``make synth``): no wire load, no clock tree, no hold check.
* Area, reduced build (``make synth BUILD=reduced``): 601,751 standard cells against
  530,000. Over their budgets: ``stf_qm`` 178,494 (60 k; write rings 72 k and per-queue
  head state 59 k), ``stf_csr`` 105,552 (75 k; configuration registers, watermark compares
  per entry, accumulators), ``stf_adm`` 99,901 (80 k; a read mux and a write-back per
  update lane and entry), ``stf_sch`` 22,009 a pipe (20 k; the RATE/BURST register copy in
  flops, which the register window reads in the setup cycle).
* Area, default build (``make synth-unit … BUILD=default``): ``stf_qm`` 459,738 (150 k),
  ``stf_adm`` 274,459 (200 k), ``stf_csr`` 202,027 (100 k), ``stf_sch`` 56,956 a pipe
  (40 k); the sum of the units is about 1.28 M against 1,000,000 (``stf_fcm`` and
  ``stf_rd`` from ``make synth``'s unit step of the default build before the SECDED encoder
  change: 46,320 and 18,970 a pipe).
* Layout (``make pnr``): only ``stf_cng`` is clean on this tree; ``stf_ing_p*``,
  ``stf_sch_p*``, ``stf_fcm`` and the macro blocks were not run. ``stf_rd_p0`` (two
  attempts) reached global route clean (0 overflow, WC setup +461.0 ps, hold +85.6 /
  +20.1 ps at WC / BC) and ran out of its 7 GB cap at 80–90 % of detailed route's first
  pass: detailed route holds a quarter of the die's workers at once and this die needs
  more than 7 GB.
* Layout: more than 16 RAM macros a block in ``stf_csr`` (26) and ``stf_mcr`` (29 reduced,
  30 default; 16 of them the two release tables at 13 … 14 of 64 bits a row); they need
  packed rows or several layout blocks. ``stf_buf`` and ``stf_lnk`` are split into blocks of at most 16
  (unit contracts, "Layout blocks"), which ``make pnr`` does not list yet.
* Cover points of the test plan not written yet: shaper non-conformance (SP and DWRR
  queue, port bucket empty) and the counter RAM read forwarding (inside units reworked by
  the area work); ``make coverage`` passes without them.
* Fresh soak seeds on this tree: 5 a build (``make soak N=5 SOAK_BASE=128000``, all pass),
  short of the 20 a build asked, for time.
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
* ``make formal``: its total wall and core time are not measured with the stf_qm and
  stf_sch runs (about 7 solver minutes more, on a loaded machine); it is expected over
  the budget of 8 minutes with 4 jobs and 25 core-minutes while the free list is bounded.
* Gate-level checks (``make gls``) are not built.

Verification limits
-------------------

* Soak seeds mixed_a 123007, 123014, 123015, 123019 and reduced 123016 pass since the
  stimulus is drawn from generators seeded by +SEED alone (new frames, RECLAIM peaks 72 …
  125 of 128); their earlier failures (RECLAIM peaks past ``RECLAIM_ALLOW``, a
  ``DT_LIMIT`` frame admitted after a re-enable, ``o_pfc_xoff[0][1]`` low at about cycle
  40,700) were not traced and are not reproduced by this tree.
* The port drain's release time is not stated; the model takes each drained frame's
  release from ``QDEPTH`` reads, so ``o_pfc_xoff`` of a PG with held cells is checked
  between two bounds, and admission during a drain is predicted up to the poll lag (the
  decisions the lag could turn are counted on each test's ``DRAIN`` line).
* Multicast: the model takes the copy-test lags of nodes, C[q], packet entries and
  ``PORT_EN`` from the interface specification (Lags, copy tests; Egress, PORT_EN write);
  replication stalls and the reclaim walker's context and table-bank waits are not
  modelled, so packet-entry returns under walker backlog are not exact and the soak keeps
  multicast thresholds at alpha ≥ 2.
* Reclaim backlog above ``RECLAIM_ALLOW``: the walker's frees are not seen at the ports,
  so the model takes the excess as 0 and a run passes only when its excess (RECLAIM peak
  − ``RECLAIM_ALLOW``) is below the least SHFREE cut that turns one of its admission
  tests (``mc_jumbo_reclaim`` keeps every test far from its limit); SHFREE reads under
  the excess are checked between bounds only.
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
