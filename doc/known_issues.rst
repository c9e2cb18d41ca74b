Known issues
============

One line and its reason for each failing test, missed or unmeasured target, feature not
yet built and weakness found. Tests listed as ``known`` in ``dv/tests/tests.list`` run in
``make test`` and are reported, without failing it.

Failing tests
-------------

* ``shaper_pause_drain`` on mixed_b (seed 89): the rate check after the pause finds 7.8
  Gb/s for a queue shaped at 5 Gb/s. A fault of the test, not of the shapers: with XOFF_TH
  64 cells the lossless queue holds less than its BURST when the pause ends and its
  source (30 % of line rate, stopped by PFC) refills it slower than the bucket empties, so
  the queue is not backlogged and its unspent burst shows in the window; the prefix bound
  R_B (n + K) + BURST + L holds. To fix: feed the queue at line rate, and check the window
  only while the queue is backlogged.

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
  under incast (``cut_leak`` cuts a lossy queue), full-rate two-copy multicast, a
  multicast walk stopped by an uncorrectable link word (its leak report to ``LEAKED``);
  see the design review table.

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
* Watchdog tests: the model drains a stormed queue at E, so SHFREE and XOFF while a queue
  drains are not predicted (the specification says so); the ``o_pfc_xoff`` check is held
  off for 500 cycles plus 16 a drained cell. Storm timing is exact only while the queue is
  not being served when its pause rises (the model takes a frame off the head at its first
  egress beat); the tests arrange that. Port disable with a queue in storm, ``ENABLE``
  cleared in storm, a map change in storm and a queue cut in storm are modelled but not
  tested.
* ``watchdog_restore`` on the reduced build once saw ``o_pfc_xoff[1][4]`` low where the
  model had XOFF, two ticks after a storm exit (seed 73, test code before the pool
  read-back after the exit); it did not recur after that change moved the traffic by a
  few cycles. Not explained: written up for the watchdog designer.
* Shaper tests work the expected bytes from the specification's bound (no bucket model);
  frames are timed by their first egress beat, with 64 cycles and a frame of another
  queue allowed at each window edge. Multicast shaping, ``SHP_OVERHEAD`` writes and RATE
  changes under traffic are not tested.

Targets not yet measured
------------------------

* 425 MHz in ASAP7: no synthesis or timing run yet. Unit designers' estimates name the
  deepest paths: ``stf_adm`` LL_FLOOR stage into 128 XOFF flops, the ``stf_buf`` bank
  schedule into the RAM address, the ``stf_csr`` counter add, ``stf_qm`` corrected node
  data into the per-queue state without a register.
* Lossless incast is measured with the incast port's MAC draining at three times line
  rate to keep the run short (still 5:1 oversubscribed).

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
* The DWRR share check runs only in ``dwrr_shares`` (small quanta), not in every test.
* After a leak (an uncorrectable link word), ``AUDIT_ERR`` counts once per audit pass, so
  it grows by thousands; ``ecc_inject`` prints it and does not check it.
* Throughput with uniform 64 … 9,216 B frames: lowest port 24.74 Gb/s (98.9 %) over a
  window of about 47 frames a port; not yet shown whether the shortfall is the block's
  or the window's.
