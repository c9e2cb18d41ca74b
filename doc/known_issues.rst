Known issues
============

One line and its reason for each failing test, missed or unmeasured target, feature not
yet built and weakness found. Tests listed as ``known`` in ``dv/tests/tests.list`` run in
``make test`` and are reported, without failing it.

Failing tests
-------------

None: every test in ``dv/tests/tests.list`` is listed as ``pass``.

Features not yet built
----------------------

* Token-bucket shapers per queue and per port (``stf_sch``): registers reserved.
* WRED (``stf_cng`` returns no drop verdict; LFSRs not built) and the ``WRED`` reason.
* PFC watchdog (storm detect, ``WATCHDOG`` drops, drain, restore) and the
  ``DRAIN_WATCHDOG`` reason.
* Per-PG headroom watermark registers.
* Counter RAMs: the counters of ``stf_csr`` are flops.
* ``make mutants`` and ``make pnr`` (ASAP7 at 4,096 cells) are not in the Makefile yet.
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

* 425 MHz in ASAP7, default build: not measured. ``make synth`` (default build) was
  stopped by the machine's out-of-memory killer at 10.8 GB in the Yosys techmap step,
  after 1 h 38 min, while other jobs shared the machine; the default build has no cell
  count, area or slack yet. Unit designers' estimates name the deepest paths: ``stf_adm``
  LL_FLOOR stage into 128 XOFF flops, the ``stf_buf`` bank schedule into the RAM address,
  the ``stf_csr`` counter add, ``stf_qm`` corrected node data into the per-queue state
  without a register. Two of them were shortened without a timing run (the SHFREE sum
  and the HEADROOM share of the LL_USED path in ``stf_adm``, same values and lags).
* Reduced build (the later ``make pnr`` build): ``make synth BUILD=reduced`` once stopped
  by the out-of-memory killer at 5.4 GB (step after memory mapping, 66 min) and, rerun,
  was in ABC technology mapping after 55 min when this was written: its cell count is not
  measured. ``make synth`` needs a machine with about 12 GB free for the default build.
* ``syn/sta.tcl`` and ``syn/synth_report.py`` have run on a hand-written four-cell
  netlist only (report formats of OpenSTA 3.1), not on a netlist of the design.
* No timing fix was checked by a synthesis run; the two attempts at closing the slow
  corner were not made. The remaining failing paths are unknown.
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
* SHFREE is one registered 5-term sum (LEAKED and the reclaim excess are folded into a
  registered base) with two max selections (pool overruns); its timing at 425 MHz is
  unproven until the default build's synthesis runs.
* The synthesis view of ``stf_ram_sp`` relies on a macro's output holding its last read
  while the macro is idle or writing; the platform's one-port models drive X when idle
  and the old word on a write. ``stf_buf`` and ``stf_lnk_mem`` take the data in the cycle
  after the read; the other callers were not checked for a later use.
* ``fakeregfile_128x64`` has no read-during-write behaviour in its Liberty; the
  ``stf_ram_tp`` contract (old word on a read of the row written in that cycle) is
  assumed of it. No caller uses ``stf_ram_tp`` yet.
* ``make synth`` times before placement: ideal clock, no wire load and no buffering of
  high-fanout nets (the netlist from Yosys has none), and the reset is left out; slacks
  on nets of high fanout are pessimistic and those of long wires optimistic.
* The ``stf_rd`` reorder buffers (16 × 1,024 bits per pipe) stay flops;
  ``SYNTH_MEMORY_MAX_BITS`` is raised to 16,384 for them.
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
