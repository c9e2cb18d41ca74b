Known issues
============

One line and its reason for each failing test, missed or unmeasured target, feature not
yet built and weakness found. Tests listed as ``known`` in ``dv/tests/tests.list`` run in
``make test`` and are reported, without failing it.

Failing tests
-------------

Every test in ``dv/tests/tests.list`` is listed as ``pass``. Three specification changes
of the statistics work wait for the reference model and two test checks, which this
branch does not edit; until they change, these fail:

* every top-level test of the default and mixed_b builds, on ``SHFREE``: the model keeps
  QMIN 8 at reset for every unicast queue (``reg_info``, ``reset_shfree``), the block now
  resets QMIN to 0 for queues fed only by lossless TCs (MIN_RSV 768, not 1,024, in the
  default build; 384, not 512, in mixed_b); ``env_model`` checks the model against the old
  figures (6,308 and 2,996; now 6,564 and 3,124);
* ``csr_access``: the same QMIN reset values, and random ``LOSSLESS_TC`` values with more
  than two bits, now refused (the model's ``reg_write`` applies them);
* ``cut_leak``: it requires ``AUDIT_ERR`` > 0 after the cut, but a leak that LEAKED counts
  is no longer an audit error (it must now read 0).

With those model and test lines changed in a scratch copy (not committed), these pass:
default ``smoke``, ``bad_input``, ``multicast_basic``, ``csr_access``, ``ecc_inject``,
``cut_leak``, ``incast_lossless``, ``env_model``; reduced ``smoke``, ``bad_input``,
``csr_access``, ``ecc_inject``, ``cut_leak``, ``env_model``; mixed_b ``smoke``,
``multicast_basic``, ``env_model``; mixed_a ``smoke``, ``env_model``.

Features not yet built
----------------------

* Token-bucket shapers per queue and per port (``stf_sch``): registers reserved.
* WRED (``stf_cng`` returns no drop verdict; LFSRs not built) and the ``WRED`` reason.
* PFC watchdog (storm detect, ``WATCHDOG`` drops, drain, restore) and the
  ``DRAIN_WATCHDOG`` reason.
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
* Lossless incast is measured with the incast port's MAC draining at three times line
  rate to keep the run short (still 5:1 oversubscribed).

Weaknesses
----------

* ``stf_qm`` write queues are 16 deep with near-full at 8 free; that this covers the
  enqueues already inside the ingress pipelines when near-full rises is a rate argument,
  not a proof; a test with all enqueues on one node bank is missing.
* ``stf_qm`` tracks per-ingress-port cells for two lossless queues per port. ``LOSSLESS_TC``
  refuses more than two TCs, and ``LOSSLESS_TC``/``TC_QMAP`` writes that move a lossless
  queue are refused while ``LL_USED`` or ``HR_USED`` is not 0; a write in the 4 cycles
  between a lossless frame's SOP decision and its first charge is not refused, so that
  frame can still take a third slot (reasoning, no test).
* ECC events give the address of the lowest-bank error only.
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
* QMIN resets to 0 only for queues that the reset maps feed from lossless TCs alone; after
  software changes ``LOSSLESS_TC`` or ``TC_QMAP``, QMIN of the queues concerned is its to
  set (MIN_RSV counts every unicast queue's QMIN).
* ``port_disable_mc`` runs only on the default build: with 4 ports per pipe the disabled
  port is one of its sources, and the copies suppressed to it count as ``SUP_SRC``.
* The coverage build reads a few unit-internal signals by hierarchical name
  (``dv/tb/stf_cover.sv``); renaming them breaks ``make coverage`` only.
* The DWRR share check runs only in ``dwrr_shares`` (small quanta), not in every test.
* The holders' audit counts a mismatch once it has stood 8 cycles with one value (leak
  reports reach LEAKED a few cycles after the holders drop the cells); a mismatch that
  lasts less is not reported. The sweep audit counts once per run of mismatching passes.
* Counter RAMs are kept twice (a mirror per lane for register reads): 344 Kbit in the
  default build. The PFC transition RAM (16 rows of 1,024 bits) maps onto 128-row macros
  with most rows unused; a narrower sweep (one port and TC group a cycle) would fit better.
* The statistics read path (four 64-bit operands, two adds) and the 64-bit field adds of
  the counter lanes are untimed until synthesis runs.
* Drained multicast copies count in their queue's ``Q_DROP`` counters but not in
  ``DROP[13]`` or ``DROP_FRAMES`` (as before); ``len`` of a giant saturates at 16,383.
* Throughput with uniform 64 … 9,216 B frames: lowest port 24.74 Gb/s (98.9 %) over a
  window of about 47 frames a port; not yet shown whether the shortfall is the block's
  or the window's.
