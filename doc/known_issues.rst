Known issues
============

One line and its reason for each failing test, missed or unmeasured target and weakness
found. Tests listed as ``known`` in ``dv/tests/tests.list`` run in ``make test`` and are
reported without failing it. Detail is in the interface specification and the unit
contracts.

Failing tests
-------------

* ``soak`` mixed_a seeds 123007, 123014, 123019 (60,000 cycles): the multicast reclaim
  backlog passes ``RECLAIM_ALLOW`` (peaks 135 … 163 of 128), where the specification leaves
  SHFREE unpredicted, so the run fails its own RECLAIM check (a test limit; 123007 and
  123019 fail on the coverage binaries only, 123014 on the normal ones).
* ``soak`` mixed_a seed 123015 (coverage binaries only): a lossy frame that the model drops
  ``DT_LIMIT`` after the run's last port re-enable is admitted; read as the model's lag in
  releasing frames still held by a drain at a re-enable, not traced.
* ``soak`` reduced seed 123016: ``o_pfc_xoff[0][1]`` stays low where the model sets XOFF
  (about cycle 40,700), with no drain holding cells; not traced, the faulty side unknown.

Targets missed or not yet measured
----------------------------------

* Throughput at 129 B (``unicast_129``, default): one port 24.98 Gb/s while backlogged (11
  starved cycles, worst work gap 26), the other 15 at 25.00: ``stf_fcm`` frees that wait
  for a bank's bitmap hold the reader's free FIFO, so reads pause (20 cycles of gap and
  25.00 Gb/s on every port before the bitmap moved into RAM).
* 425 MHz margin: ``make synth BUILD=reduced`` meets the clock before placement only just
  (+20.8 ps after ``repair_design``, −94.4 ps as synthesized), short of the +150 ps aimed
  at for wires and the clock tree; worst paths ``stf_adm`` charge answer to ``stf_lnk``.
  ``stf_fcm`` after its later steering change: +30.0 ps alone (``make synth-unit
  UNIT=stf_fcm BUILD=reduced``, ``i_ing_free_valid`` to ``better_r``); the whole design
  was not synthesized again after it.
* 425 MHz, default build: not synthesized as a whole; ``stf_adm`` (not reworked) has not
  finished ``make synth`` in any run so far (over 40 min in ABC at 6.7 GB before), and the
  run after the reworks was stopped for time.
* Timing is before placement (``make synth``): no wire load, no clock tree, no hold check,
  fast corner not reported for the whole design.
* Area, reduced build (``make synth-unit … BUILD=reduced``, budgets of the area plan):
  ``stf_qm`` 231,997 (60 k), ``stf_adm`` 168,139 (80 k, not reworked), ``stf_mcr`` 115,884
  (50 k), ``stf_csr`` 105,290 (75 k), ``stf_buf`` 75,359 (55 k, not reworked), ``stf_ing``
  29,007 a pipe (25 k), ``stf_sch`` 29,092 a pipe (20 k), ``stf_cng`` 18,109 (15 k). Met:
  ``stf_rd`` 13,059 a pipe (20 k), ``stf_fcm`` 21,868 (30 k). Whole reduced build 903,805
  (``make synth BUILD=reduced``) against 530,000.
* Area, default build: measured for ``stf_mcr`` 133,971 (70 k), ``stf_csr`` 201,563
  (100 k) and ``stf_fcm`` 135,341 (70 k; before its bitmap moved onto macros); the other
  units not synthesized in the default build since their rework.
* Remaining area by structure: ``stf_qm`` per-queue counts and ``stf_qm_llsum`` in flops
  with adders per entry (151 k) and the write rings' node-id compares (73 k); ``stf_mcr``
  refcounts in flops (50 k) and the copy-node map (38 k); ``stf_csr`` configuration
  registers and access path; ``stf_ing`` skid FIFO (12.5 k); ``stf_sch`` token counters
  in flops (20.8 k); ``stf_cng`` watchdog timer per unicast queue (10.6 k).
* Layout (``make pnr``): only ``stf_cng`` is laid out clean; ``stf_ing_p*``, ``stf_sch_p*``,
  ``stf_fcm`` and the macro blocks were not run. ``stf_rd_p0`` (two attempts)
  reached global route clean (0 overflow, WC setup +461.0 ps, hold +85.6 / +20.1 ps at WC
  / BC) and ran out of its 7 GB cap at 80–90 % of detailed route's first pass: detailed
  route holds a quarter of the die's workers at once and this die needs more than 7 GB.
* Layout: more than 16 RAM macros a block in ``stf_buf`` (64 reduced), ``stf_lnk`` (28)
  and ``stf_csr`` (26); these need merged arrays or several layout blocks.
* ``make coverage`` was not run on this tree; the last run (99.0 % lines, 95.6 %
  branches, 37 of 37 cover points) predates the area reworks, and the cover points for
  the watchdog, shapers, WRED and counter forwarding are not written yet.
* Fresh soak seeds (``make soak``, seeds from 123000): default 13 on the normal and 11 on
  the coverage binaries, short of 20 for time; the other builds 20 each.
* ``make formal``: the free-list properties are bounded (depth 18, three at 16, on a
  32-cell build whose initialization takes 9 cycles), too short for a freed cell to be
  allocated again; no k-induction invariants; reuse is checked by the Verilator run only.
* Gate-level checks (``make gls``) are not built.

Verification limits
-------------------

* The port drain's release time is not stated; the model takes each drained frame's
  release from ``QDEPTH`` reads, so ``o_pfc_xoff`` of a PG with held cells is checked
  between two bounds, and admission during a drain is predicted up to the poll lag (the
  decisions the lag could turn are counted on each test's ``DRAIN`` line).
* Multicast: copy-node and packet-entry visibility lags, replication stalls, reset during
  replication and ``PORT_EN`` writes against copy tests are not stated cycle-exact, so the
  soak keeps multicast thresholds at alpha ≥ 2, and ``mc_overload`` seeds are chosen away
  from the edges.
* Reclaim backlog above ``RECLAIM_ALLOW``: SHFREE is not predicted (the specification's
  excess rule is not modelled), so jumbo multicast storms on the small builds are not
  checked.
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
  ports' frees in the cycle; worst work gap of ``unicast_129`` 26 cycles (20 before).
* ``stf_qm`` write rings take 99.7 % of offered copies at two a cycle in ``qm_rate``
  (the per-bank queues they replaced took every copy); measured in one traffic mix.
* ``stf_qm`` timing margin alone: +3.0 ps before placement.
* ``LOSSLESS_TC`` / ``TC_QMAP`` writes in the 4 cycles between a lossless frame's SOP
  decision and its first charge are not refused, so that frame can take a third lossless
  slot (reasoning, no test).
* ``stf_mcr`` stalls replication when copy nodes run out instead of dropping copies; a
  copy completing during such a stall releases its packet at a lag the model does not
  predict.
* ``stf_cng`` CSR response path is combinational from request to response (port to port).
* The PFC watchdog keeps a timer for every unicast queue, not only lossless ones, and
  drains one frame at a time a pipe.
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
