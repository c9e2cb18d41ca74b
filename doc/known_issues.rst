Known issues
============

What is still open on this tree, each as what — why. Tests listed ``known`` in
``dv/tests/tests.list`` run in ``make test`` and are reported without failing it when
their first error is the one listed; any other failure fails it. Detail is in the
interface specification, the unit contracts, the layout notes, the verification
notes (Limits, CI time) and the formal checks (Limits).

Failing tests
-------------

* ``soak`` mixed_a 200014 (``known``) — model: a re-enabled port's held lossless frame
  leaves its PG's buckets open, and the model clears an ``o_pfc_xoff`` bit the block keeps.
* ``mc_cut_complete`` default, reduced (``known``) — a cut multicast queue's lost copies never
  complete: their packets keep SHARED, MC_USED, P and their table entries (the copy tests hold
  fewer copies after), and their cells are neither freed nor in ``LEAKED``. Once the chain
  is cut nothing names the packets of the lost copies; the mend keeps each node's
  predecessor and its packet (or source and TC) in the node words and walks the cut queue
  back from its tail, and is not built.
* ``uc_cut_lossy_p`` default, reduced (``known``) — a cut lossy unicast queue's lost frames keep
  their P in ``PG_CELLS``: the cut releases the lossy cells as one sum with no source or TC
  (lossless cells are summed per source); the same walk mends it.

Targets missed
--------------

* Area, reduced: 590,017 cells against 530,000 — over: ``stf_qm`` 187,179 (60 k),
  ``stf_csr`` 99,559 (75 k), ``stf_adm`` 80,441 (80 k), ``stf_sch`` 22,009 a pipe (20 k).
* Area, default: 1,245,974 cells against 1,000,000 — over: ``stf_qm`` 482,392 (150 k),
  ``stf_adm`` 221,162 (200 k), ``stf_csr`` 189,658 (100 k), ``stf_sch`` 57,638 (40 k).
* 425 MHz, default: +71.2 ps at WC, short of the +150 ps aim — ``stf_qm_llsum``'s enqueue
  lane does lookup, read, add and write-back in one cycle.
* BC hold before the clock tree: −2.3 ps in both builds — a flop drives a RAM macro's pins
  directly (``stf_buf`` into the ROBs, ``stf_mcr`` its refcounts); closed only in layout.
* ``mesh_129`` default: ports 1 and 6 at 24.99 Gb/s — 1 … 4 wire-idle cycles at the start
  while all 16 ports start at once (first frame past the idle-block latency).
* ``make pnr BUILD=reduced``: 15 of 38 blocks clean on this tree's netlists (README, Layout)
  — the blocks below.
* ``stf_rd_p0`` layout — detailed route out of its 7 GB cap, twice (on an earlier netlist).
* ``stf_lnk_mem_info_lo`` layout — detailed route out of its 10 GB cap, on a die cut to
  its macros.
* Glue blocks: none clean; ``stf_mcr_glue`` in trials — on the tables' final layouts the
  power grid fails (``PDN-0006``): the tables route on M7, where the glue's straps run.
* ``stf_mcr_glue`` on placement abstracts: WC setup −896.9 ps — the abstract's clock pin
  is the table's unbuffered clock net (401.6 fF).

Not run
-------

* Detailed route of ``stf_fcm``, ``stf_rd_p1``, ``stf_lnk_mem_info_hi``, ``stf_buf_bank``
  (global route clean) — about 9 to 14 GB each, more than the machine had free.
* Detailed route of ``stf_qm_llsum`` and ``stf_qm_cnt`` — started, stopped unfinished for
  time (5.6 GB each in the first pass; llsum 7,008 violations after it).
* Layout of ``stf_ing_p0`` on this tree's netlist — clean on an earlier one whose hash (with
  source paths) does not match.
* Layout of ``stf_ing_p1``, ``stf_buf_xbar``, ``stf_adm_q``, ``stf_adm_pg``,
  ``stf_qm_node_next``, ``stf_qm_wq_info``, ``stf_qm_qstate0/1`` and five glue blocks — not run.
* Layout of the default build — not required (layout is of the reduced build); eleven of
  its blocks are over 40,000 cells (``make synth``: ``stf_qm_qstate0/1`` 112,509 and
  113,955, ``stf_adm_q`` 113,322, ``stf_csr_glue`` 100,227, …), so it would need more cuts.
* ``make gls`` of the default build (1,245,974 cells) — ``make gls`` runs the reduced
  netlist.
* Whole-design timing after placement — ``make synth`` times before placement (ideal
  clock, no wire load); placed timing is per layout block only.
* ``make formal``: ``fl_stack`` under Verilator — Verilator rejects the harness's defparam
  into the bank generate loop.
* ``incast_line_rate`` at the default thresholds — it runs at XOFF_TH 32 / XON_TH 16.
* Unit testbenches on builds other than default — ``make test`` builds them on default.
* ``dwrr_shares`` and ``xoff_toggle`` on the builds with four ports a pipe — the tests take
  TC k to queue k and a destination port 8 (``PORTS_PER_PIPE + 4``), so they fit only eight
  ports a pipe with the default ``TC_QMAP``; run on reduced they fail for that reason.
* Shapers: multicast shaping and rate changes under traffic — no test.
* Top-level checks of writes to the error counters, ``ECC_CORR64`` and multicast-queue
  watermarks — not compared (verification notes, Limits).
* WRED and ECN: profile and seed write lags at the top level — not checked;
  ``wred_profile`` runs one seed a build.

Verification limits
-------------------

* Port drain: a drained frame's release is checked against its earliest cycle only — after
  it XOFF between bounds; ``o_pfc_xoff`` not compared while a lossless share or bucket is open.
* Port drain in the model: MIN-only frames, tests with a WRED drop verdict and multicast SOP
  tests a drain leaves open are left as decided — only SHFREE tests are taken from the block.
* Open lossless buckets after a drain: taken from ``PG_CELLS`` for up to four frames a PG,
  and not while a held frame of the PG may have been released (soak mixed_a 200014).
* Replication stalls not modelled (copy nodes out; hand-off FIFO full) — the soak keeps
  multicast thresholds at alpha ≥ 2.
* Copy hand-off FIFO (16 pairs) can fill, no test drives it full (``c_handoff_stall``) —
  ``stf_qm`` bounds neither how long nor how often its copy ready is low.
* ``MC_FULL``'s packet-table half — modelled, but no test fills the table.
* Copy tests count a released packet's entry free 4 cycles after its release — before the
  reclaim walker returns it; a job start waits when its table bank is empty.
* Reclaim excess: an admission the model's bounds leave open is taken as admitted — a
  refusal there is not undone (the run fails): the undo was wrong once, not traced.
* Watchdog: SHFREE between bounds, drained PGs' ``o_pfc_xoff`` unchecked 500 + 16 a cell
  from entry — the model drains at entry. Frames queued at X, ``PORT_EN`` at X: untested.
* Soak seeds mixed_a 123007, 123014, 123015, 123019 and reduced 123016 pass — their
  failures on an older stimulus were not traced.
* Free-plus-in-use check — has a margin; held 5,000 cycles after a port disable, off after
  a queue cut.
* DWRR at the top level — checked over windows of whole frames; ``dwrr_shares`` keeps the
  specification's bound.
* Line-rate checks leave multicast copies out; the egress lag is checked only in the
  permutation, mesh and incast tests — the work-gap bound of 50 is a proposed figure.
* Work gap after a re-enable while a drain runs — not counted until the port's next beat,
  at most to the largest held frame's no-wait release; a slower drain counts.
* The write rings' 15-entry worst case (``wq_bound.py``) — checked by simulation, not
  proved.
* ``make mutants``: ``m12``, ``m15`` waived — timing only, within the stated bounds;
  ``m03`` proved equivalent with two units as black boxes.
* ``make formal``: ``stf_qm`` order bounded at depth 6, ``stf_sch`` progress at depth 50
  with two of four queues loaded — solver time.
* ``make formal``: at the unit's thresholds (8 and 6) the free-list RAM stack is checked
  by the 32-cell bounded run and Verilator only — no build there reaches a spill.
* ``stf_qm`` formal build at 256 cells — ``stf_qm_cnt`` does not elaborate below 256 (sums
  narrower than a frame's delta).

Weaknesses
----------

* ``make formal`` limits its tasks by wall-clock time — a heavily loaded machine can fail
  it.
* ``make mutants``: ``m08``, ``m18``, ``m25`` rebuild in full — their fault adds or removes a
  Verilator model variable, in a header every generated file includes.
* ``make mutants``: a copy's grouped compiles take up to 0.7 GB each on the reduced bench
  (0.2 file by file), up to nine at once — the price of the groups' shorter core time.
* ``make mutants`` runs each mutant's test on the unmutated binaries too — seven top-level
  and six unit runs that ``make test`` also makes.
* ``stf_fcm``: a bank's frees can wait up to 137 cycles while it is allocated every cycle
  — one bitmap read-modify-write a bank a cycle.
* ``stf_qm`` write rings — take 99.7 % of offered copies at two a cycle (``qm_rate``).
* ``stf_mcr`` stalls replication when copy nodes run out — it does not drop copies.
* ``stf_cng``'s register response — combinational from request to response.
* PFC watchdog — drains one frame at a time a pipe, times only the first two lossless TCs'
  queues.
* A ``Q_CNT`` access — waits for a cycle without an event on the queue's lanes.
* ``cnt_a`` of lossless frames — carried, read by no unit.
* ECC events — give the address of the lowest-bank error only.
* Drained multicast copies count in ``Q_DROP``, not in ``DROP[13]``; a giant's ``len``
  saturates at 16,383.
* Synthesis views assume a macro's output holds its last read while idle and the
  ``fakeregfile`` read-during-write returns the old word — neither is in the Liberty.
* RAM tiling puts shallow arrays on deep macros — to keep the macro count down.
* The coverage build reads a few unit-internal signals by hierarchical name.
* A bench build stopped mid-way once left ``build/ccache`` so that the next two builds
  crashed on the precompiled header — an emptied cache and a later warm one passed.
* Shapers: toggling a bucket between unlimited and a rate every few cycles can take its
  tokens below the ``a_tok_floor`` assertion's bound.
