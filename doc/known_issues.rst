Known issues
============

One line and its reason for each failing test, missed or unmeasured target, feature not
yet built and weakness found. Tests listed as ``known`` in ``dv/tests/tests.list`` run in
``make test`` and are reported, without failing it.

Failing tests
-------------

* ``soak`` on default (seed 80): a frame queued to port 2 leaves whole after ``PORT_EN``
  cleared the port (the model drained it at the write); the specification does not say
  what happens to a frame already read when the disable takes effect.
* ``soak`` on reduced (seed 83): ``o_pfc_xoff[0][1]`` stays high some 1,300 cycles after
  the model's XOFF cleared (lossless TC 1 sharing a queue with lossy TCs, port disables in
  the run); not yet known whether the block or the model is wrong.
* ``unicast_9216`` on mixed_a (seed 26): 9,216-byte lossy line-rate permutation traffic at
  reset configuration takes DT_LIMIT drops (block and model agree): SHFREE from reset is
  990 cells while store and forward keeps about 144 cells a port accounted. Whether this
  build must carry it at reset pools is an open question to the specification.

Features not yet built
----------------------

* Token-bucket shapers per queue and per port (``stf_sch``): registers reserved.
* WRED (``stf_cng`` returns no drop verdict; LFSRs not built) and the ``WRED`` reason.
* PFC watchdog (storm detect, ``WATCHDOG`` drops, drain, restore) and the
  ``DRAIN_WATCHDOG`` reason.
* Per-PG headroom watermark registers.
* Counter RAMs: the counters of ``stf_csr`` are flops.
* The RAM wrapper ``stf_ram_sp`` has its simulation model only; its mapping to the ASAP7
  fakeram macros for synthesis is not written yet.
* ``make mutants``, ``make synth`` and ``make pnr`` (ASAP7 at 4,096 cells) are not in the
  Makefile yet.
* Tests not written yet: NEXT/INFO double-bit errors (queue cut) of a lossless queue
  under incast (``cut_leak`` cuts a lossy queue), a watchdog drain with credits held at
  zero (the watchdog is not built; ``disable_zero_credit`` covers the disabled port),
  full-rate two-copy multicast, a multicast walk stopped by an uncorrectable link word
  (its leak report to ``LEAKED``); see the design review table.

Verification limits
-------------------

* ``make formal``: the free-list properties of ``stf_fcm`` are bounded only (depths 22 to
  26 from reset; initialization takes 17 cycles, so 5 to 9 cycles of traffic), too short
  for a freed cell to come round its list again: reuse is checked by the Verilator run of
  the same properties. The ``stf_mcr_rc`` proofs (k-induction) send updates to the first
  8 packet entries only, as ``MC_PKTS`` is not a build parameter. ECC, injection and leak
  paths are outside the formal harnesses.
* ``make coverage`` counts a branch of combinational logic as hit when it is evaluated
  between clock edges; its cover point for the last free cell wanted by both pipes is
  read as both pipes' SOP tests in one cycle with SHFREE ≤ 1.
* ``make mutants`` is not built (see above).

Targets not yet measured
------------------------

* 425 MHz in ASAP7: no synthesis or timing run yet. Unit designers' estimates name the
  deepest paths: ``stf_adm`` LL_FLOOR stage into 128 XOFF flops, the ``stf_buf`` bank
  schedule into the RAM address, the ``stf_csr`` counter add, ``stf_qm`` corrected node
  data into the per-queue state without a register.

Weaknesses
----------

* ``stf_qm`` write queues are 16 deep with near-full at 8 free; that this covers the
  enqueues already inside the ingress pipelines when near-full rises is a rate argument,
  not a proof; a test with all enqueues on one node bank is missing.
* ``stf_qm`` tracks per-ingress-port cells for two lossless queues per port; a third
  lossless queue on a port would leak P/HR on a cut.
* ``stf_fcm`` reports one refusal a cycle: two refused frees or allocations in one cycle
  are counted once. ECC events give the address of the lowest-bank error only.
* ``stf_mcr`` stalls replication (instead of dropping copies) when copy nodes run out,
  and keeps a copy-node-to-queue map because the copy completion record carries no queue.
* The reference model does not predict ``NO_CELL`` or the job-FIFO part of ``MC_FULL``,
  and replicates at the last ingress beat: multicast copy checks, copy ECN and multicast
  ``DT_LIMIT`` are exact only away from their thresholds. It drains a disabled port's
  frames at the ``PORT_EN`` write, not at the block's drain reads, so admission that
  depends on SHFREE during a drain is not predicted (the interface specification says
  so).
* ``stf_mcr``: a copy that completes while its packet's replication is still stalled
  (copy nodes or node-map write buffers at their mark for about 20 cycles) releases the
  packet 2 cycles after replication ends, not 5 cycles after the copy: not predicted.
  The per-completion release table adds four 512 × 14 single-port tables.
* SHFREE is one registered 7-term sum with two max selections (pool overruns); its
  timing at 425 MHz is unproven until synthesis runs.
* MIN_RSV holds QMIN (reset 8) for lossless queues too, whose cells never use MIN: 256
  cells of the default build are reserved unused unless software sets those QMIN to 0.
* The lag from a pool or threshold register write to SHFREE and XOFF is not stated in the
  interface specification; tests write them before traffic.
* ``port_disable_mc`` runs only on the default build: with 4 ports per pipe the disabled
  port is one of its sources, and the copies suppressed to it count as ``SUP_SRC``.
* The coverage build reads a few unit-internal signals by hierarchical name
  (``dv/tb/stf_cover.sv``); renaming them breaks ``make coverage`` only.
* After a leak (an uncorrectable link word), ``AUDIT_ERR`` counts once per audit pass, so
  it grows by thousands; ``ecc_inject`` prints it and does not check it.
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
  held 5,000 cycles after a port disable and off after a double-bit flip or queue cut.
* ``incast_line_rate`` sets XOFF_TH 32 and XON_TH 16 on TCs 3 and 4 (the reduced build's
  reset values) so that ten XOFF/XON cycles per PG fit in about 650,000 cycles; at the
  default build's 128 / 64 the sustained incast is not run. The headroom a PG takes after
  XOFF (peer delay, frame in progress) does not depend on the threshold.
* ``soak`` keeps multicast queues and ``ALPHA_MC`` at alpha ≥ 2, ECN off on multicast
  queues, disables a port only after every frame to it has been taken at ingress (and
  sends it nothing while disabled), and never resets the block: the model is exact only
  away from the multicast thresholds and does not follow a drain in progress.
