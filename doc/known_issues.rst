Known issues
============

What is still open on this tree: one line and its reason each. Tests listed ``known`` in
``dv/tests/tests.list`` run in ``make test`` and are reported without failing it. Detail is
in the interface specification, the unit contracts, the layout notes and the verification
notes (Limits).

Failing tests
-------------

* ``soak`` mixed_a, fresh seed 200014 (model side; the model before the open-admission
  rework fails it the same way, at 32,872): port 6 is disabled at 14,059 and enabled
  again at 16,565 with 12 frames of queue 24 held, the first lossless frame 127 (PG 2/5,
  51 cells); ``QDEPTH`` shows its release only at 32,990, and while it may have been
  released the buckets of PG 2/5's lossless frames stay open. At 33,000 the block holds
  ``LL_USED`` 289 and ``HR_USED`` 94, the model 218 and 165 (71 cells in HEADROOM that the
  block keeps in LOSSLESS, past ``LL_POOL`` 286), so the block keeps
  ``o_pfc_xoff[0][7]`` on ``LL_FLOOR`` where the model clears it.

Targets missed or not measured
------------------------------

* Area, reduced build: 580,533 standard cells against 530,000 (``make synth
  BUILD=reduced``); over budget after two attempts: ``stf_qm`` 177,695 (60 k; 187,179
  with its per-queue state split into layout blocks, ``make synth-unit UNIT=stf_qm
  BUILD=reduced``), ``stf_csr`` 99,559 (75 k), ``stf_adm`` 80,441 (80 k), ``stf_sch``
  22,009 a pipe (20 k).
* Area, default build: 1,232,407 standard cells against 1,000,000 (``make synth``, not
  rerun since the layout sub-blocks were kept);
  over budget: ``stf_qm`` 459,738 (150 k), ``stf_adm`` 221,162 (200 k), ``stf_csr``
  199,025 (100 k), ``stf_sch`` 57,638 a pipe (40 k).
* 425 MHz, default build: +43.0 ps at WC (``make synth``), short of the +150 ps aim
  (``stf_qm_llsum``'s enqueue lane: lookup, read, add and write-back in one cycle).
* Hold at BC before the clock tree fails by 2.3 ps in both builds (``make synth``) where a
  flop drives a RAM macro's pins directly (``stf_buf`` into the ``stf_rd`` ROB macros,
  ``stf_mcr`` into its refcount table); closed only in layout, where a block is clean.
* Timing is before placement: ideal clock, no wire load.
* Layout blocks over 40,000 cells or 16 macros: none in the reduced build (``stf_qm``
  less its sub-blocks 14,698 cells since its per-queue state split, ``make synth-unit
  UNIT=stf_qm BUILD=reduced``). Default build (``make synth-unit UNIT=stf_mcr
  BUILD=default``; the other units not run): ``stf_mcr`` less its sub-blocks 41,400
  cells (its FIFO ``u_out`` not cut out); stf_qm's halves hold 80 queues each there,
  not 24, and are not measured. A unit's glue has no netlist of its own with its
  sub-blocks as black boxes, so ``make pnr`` cannot lay it out yet.
* Glue blocks (``make pnr BLOCK=<unit>_glue``): none clean; only ``stf_mcr_glue`` is run,
  in trials. Its power grid fails on the release tables' clean final layouts
  (``PDN-0006``): the glue's M7 straps reach a sub-block's M6 power pins only where M7 is
  free over it, and the routed tables use M7, which their abstracts block whole; the
  sub-blocks of a glue would have to route to M6 only or bring their pins up on M7. On
  abstracts from placement the tables' clock pin is their unbuffered clock net (401.6
  fF), and the glue's paths into them fail (WC setup −896.9 ps after global route).
* ``make pnr``: nine blocks clean (``stf_cng``, ``stf_ing_p0``, ``stf_sch_p0``,
  ``stf_sch_p1``, ``stf_lnk_mem_link``, ``stf_lnk_mem_next``, ``stf_mcr_rc_tbl0``,
  ``stf_mcr_rc_tbl1``, ``stf_csr_ctr_eq0``); ``stf_rd_p0`` ran out of
  its 7 GB cap in detailed route twice, ``stf_lnk_mem_info_lo`` out of its 10 GB cap
  there on a die cut to its macros; ``stf_fcm``, ``stf_rd_p1``, ``stf_lnk_mem_info_hi``
  and ``stf_buf_bank`` clean to global route, detailed route not run (about 9 to 14 GB
  each: Layout, Detailed-route memory); ``stf_ing_p1``, ``stf_buf_xbar``, ``stf_mcr_out``, the sub-blocks of ``stf_adm`` and
  ``stf_qm`` and the other ``stf_csr`` sub-blocks not run to the end.
* ``mesh_129`` default: ports 1 and 6 at 24.99 Gb/s, from 1 … 4 wire-idle cycles at the
  start while all 16 ports start at once (first frame past the idle-block latency).
* Fresh soak seeds on this tree's model (``make soak N=30 BUILD=mixed_a SOAK_BASE=200000``,
  plain bench with ``B=build_plain TB_COV=0``): mixed_a 29 of 30 (200000 … 200029: 200014
  fails, above); mixed_a 140007, 140009, 140019, 150008, 180003 and 180008 pass on the
  same bench. The other builds' fresh seeds (190000 … 190019, 20 of 20 each on both
  benches) and mixed_a's on the coverage bench were run on the model before its
  open-admission rework and not since.
* ``make formal``: the free-list proof through the RAM stacks (``fl_stack``) lowers the
  banks' ``SPILL_TH`` and ``FILL_TH`` to 1 by a harness defparam, which Verilator rejects, so
  it has no Verilator run; at the unit's 8 and 6 the stack is checked only by the 32-cell
  bounded run (depth 15) and the Verilator run, and no build there reaches a spill.
* ``make formal``: ``stf_qm`` order bounded at depth 6; ``stf_sch`` progress bounded at
  depth 50 with two of four queues loaded.
* CI core time: ``.ci/run`` took 237.2 core-minutes on this tree with a layout run beside
  it, over the 200 budget; 188.8 on the idle machine at 9950fcb (the code since: two more
  listed soak seeds, scripts outside CI). Contention inflates it; the idle margin is small.
  The cuts since (mutant copies compiled in groups, ``m30`` on the ``stf_csr`` unit bench)
  were measured alone, not by a whole CI run.
* ``stf_qm_cnt`` does not elaborate below 256 cells (sums narrower than a frame's
  delta), so the ``stf_qm`` formal build has 256.

Verification limits
-------------------

* Port drain: each drained frame's release is checked against its earliest cycle only;
  ``o_pfc_xoff`` between bounds after it, and not compared while a drained lossless
  frame's HEADROOM share or a lossless frame's bucket is open (until ``PG_CELLS`` shows
  it).
* Port drain in the model: a drained frame's or packet's charges leave at the ``QDEPTH``
  read that shows the drain; SHFREE tests between its earliest release and that read that
  the held charges could turn are taken from the block (``QDEPTH`` of the frame's queue,
  queue order, egress, ``DROP[DT_LIMIT]`` for one dropped at EOP) and a refusal is undone.
  Not resolved, left as decided with the charges in and counted: MIN-only frames, tests
  with a WRED drop verdict (DT_LIMIT or WRED), multicast SOP tests (taken as admitted). A
  lossless frame's open bucket is taken from ``PG_CELLS`` only for up to four such frames
  a PG and not while a held frame of its PG may have been released (soak mixed_a 200014,
  above).
* Replication stalls are not modelled (copy nodes out; the copy hand-off FIFO full, which
  needs both pipes' ``tready`` low together in 12 cycles); the soak keeps multicast
  thresholds at alpha ≥ 2.
* The copy hand-off FIFO (16 pairs) can still fill, since ``stf_qm`` bounds neither how
  long nor how often its copy ready is low; no test drives it full (``c_handoff_stall``).
* Copy tests count a released packet's entry free 4 cycles after its release, before the
  reclaim walker returns it to the table; a job start waits when its table bank is empty.
* Reclaim excess: the model keeps RECLAIM between the fastest walker and none; an
  admission the bounds leave open is taken as admitted and confirmed at egress, and a
  refusal there is not undone (the run fails), since the undo was wrong once, not traced.
* Watchdog: the model drains a stormed queue at entry; SHFREE during the drain is
  checked between bounds, and ``o_pfc_xoff`` of the drained frames' PGs not at all until
  the hold ends (500 cycles plus 16 a drained cell), ``XOFF_CNT`` taking the pin's rises;
  frames still queued at X (drain behind the exit) and ``PORT_EN`` written at X untested.
* ``watchdog_restore``'s ``o_pfc_xoff[1][4]`` low after a storm exit (reduced seed 73,
  seen once) is closed: it was the SOP decision's XOFF read a cycle stale, since fixed
  (Design review findings, row 77); none of 269 fresh-seed runs of the watchdog tests
  (reduced and default, plain and coverage benches) shows it on this tree.
* Soak seeds mixed_a 123007, 123014, 123015, 123019 and reduced 123016 failed on an
  earlier stimulus and pass now; their earlier failures were not traced.
* The free-plus-in-use check has a margin and is held for 5,000 cycles after a port
  disable and off after a queue cut.
* DWRR at the top level is checked over windows of whole frames; ``dwrr_shares`` keeps
  the specification's bound.
* Line-rate checks leave multicast copies out; the egress-lag check runs only in the
  permutation, mesh and incast tests; the work-gap bound of 50 is a proposed figure.
* Work gap after a re-enable while a drain runs: the drain's frame is not visible, so the
  gap is not counted up to the port's next beat, at most to the no-wait release of the
  largest held frame the drain may have taken (up to 6 cycles a cell from the write); a
  drain slowed by waits past that bound counts against the 50.
* ``incast_line_rate`` runs at XOFF_TH 32 / XON_TH 16; the default thresholds are not run
  sustained.
* WRED and ECN: profile and seed write lags not checked at the top level; ``wred_profile``
  runs one seed a build.
* Shapers: multicast shaping and rate changes under traffic are not tested.
* Writes to the error counters and the statistics ``ECC_CORR64`` and multicast-queue
  watermarks are not checked at the top level.
* The write rings' 15-entry worst case (``wq_bound.py``) is checked by simulation, not
  proved.
* ``make mutants``: ``m12`` and ``m15`` waived (timing only, within the stated bounds);
  ``m03`` proved equivalent with two units as black boxes.
* The unit testbenches run on the default build only.

Weaknesses
----------

* ``make formal`` limits its tasks by wall-clock time, so a heavily loaded machine can
  fail it.
* ``make mutants``: a copy whose fault adds or removes a model variable changes a
  generated header that every generated file includes, so it rebuilds in full (``m08``,
  ``m18``, ``m25``).
* ``make mutants``: a copy's grouped compiles take up to 0.7 GB each on the reduced bench
  (file by file 0.2), up to nine at once.
* ``make mutants`` runs each mutant's test on the unmutated binaries too, beside the same
  run in ``make test`` (seven top-level and six unit tests).
* ``stf_fcm``: one bitmap read-modify-write a bank a cycle, so a bank's frees can wait up
  to 137 cycles while it is allocated every cycle (unit one-bank storm).
* ``stf_qm`` write rings take 99.7 % of offered copies at two a cycle (``qm_rate``).
* ``stf_mcr`` stalls replication when copy nodes run out instead of dropping copies.
* ``stf_cng``'s register response is combinational from request to response.
* The PFC watchdog drains one frame at a time a pipe and times only the first two
  lossless TCs' queues.
* A ``Q_CNT`` access waits for a cycle without an event on the queue's lanes.
* ``cnt_a`` of lossless frames is carried but read by no unit.
* ECC events give the address of the lowest-bank error only.
* Drained multicast copies count in ``Q_DROP`` but not in ``DROP[13]``; a giant's ``len``
  saturates at 16,383.
* The synthesis views assume a macro's output holds its last read while idle and the
  ``fakeregfile`` read-during-write returns the old word; neither is in the Liberty.
* The RAM tiling rule puts shallow arrays on deep macros to keep the macro count down.
* The coverage build reads a few unit-internal signals by hierarchical name.
* A bench build stopped mid-way once left the compiler cache (``build/ccache``) in a
  state where the next two builds' compiles crashed on the precompiled header; a build
  with the cache emptied passed, and so did a later one with the cache warm.
* Shapers: toggling a bucket between unlimited and a rate every few cycles can take its
  tokens below the ``a_tok_floor`` assertion's bound.
