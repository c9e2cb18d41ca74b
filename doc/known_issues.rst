Known issues
============

What is still open on this tree, each as what — why. Tests listed ``known`` in
``dv/tests/tests.list`` run in ``make test`` and are reported without failing it when
their first error is the one listed; any other failure fails it. Detail is in the
interface specification, the unit contracts, the layout notes, the verification
notes (Limits, CI time) and the formal checks (Limits).

Failing tests
-------------

* ``mc_node_limit`` mixed_b 11 (``known``) — passed before this tree's block-budget
  registers and queue-cut walk: the block sends a copy the model refuses (C 145, U 144,
  317 copy nodes and 291 packet entries free at the check); the copy check's stages and
  the model's copy-test lags both changed on this tree; not traced. Default and reduced
  pass.

Targets missed
--------------

* CI core time: 269.1 core-minutes against 200 (``.ci/run`` on a1b7b9d, 35 min 15 s wall,
  with a unit synthesis beside it) — the figure on an idle machine was not measured.
* Area, reduced: 587,783 cells against 530,000 (measured before this tree's block-budget
  registers and queue-cut walk, which add about 42,000 in the units synthesized: Layout
  block size below) — over: ``stf_qm`` 187,179 (60 k),
  ``stf_csr`` 97,811 (75 k), ``stf_adm`` 80,327 (80 k), ``stf_sch`` 22,060 a pipe (20 k).
* Area, default: 1,245,974 cells against 1,000,000 (measured before this tree's unit
  changes) — over: ``stf_qm`` 482,392 (150 k), ``stf_adm`` 221,162 (200 k), ``stf_csr``
  189,658 (100 k), ``stf_sch`` 57,638 (40 k).
* 425 MHz, default: +71.2 ps at WC, short of the +150 ps aim — measured with stf_qm's
  lossless per-port sums, whose enqueue lane was the worst path; not timed since.
* Hold before the clock tree, reduced: −7.9 ps at BC (−17.4 at WC) — ``stf_top`` inputs
  reach ``stf_ing`` flops with no gate between (minimum input delay 0); and −2.3 ps where
  a flop drives a RAM macro's pins (``stf_buf`` into the ROBs, ``stf_mcr`` its refcounts;
  −2.3 ps in the default build too, on the earlier constraints). The receiving block's
  hold repair is to close them; ``stf_ing`` and ``stf_rd`` are not laid out.
* ``unicast_129``, ``mesh_64`` and ``mesh_129`` default: port 9 at 24.98 Gb/s (8 wire-idle
  cycles while a frame waits past the latency target), port 12 at 24.99 (3) and port 8 at
  24.97 (14); ``unicast_129``'s port 9 still carries 100.0 % of its offer — not traced;
  the read loop has a cycle more (the registered read return), and all 16 ports start at
  once.
* ``make pnr BUILD=reduced``: 7 of 37 blocks clean on this config (README, Layout) — the
  blocks below fail before layout or were not run.
* Block budgets: 10 of the 31 blocks other than glue fail setup before layout under
  ``syn/pnr.sdc`` (layout notes, Block budgets; each unit's netlist of its RTL here,
  ``syn/synth_units.py``, timed by ``make pnr-sta BUILD=reduced``; ``stf_qm``'s blocks on
  the netlist before the queue-cut walk) — a path from an input port to an output port, or
  more than 0.3 T of logic between a port and a flop:
  ``stf_ing_p0``/``_p1`` −1,315.8 ps (``i_chg_bucket`` and the job room into ``o_enq``,
  ``o_mc_job_valid``, ``o_rel``; ``i_adm_rsp``, ``i_pa_*`` into ``o_wr``, ``o_chg``,
  ``o_pa_pop``: registering them moves the charge, enqueue and rollback lags of stf_adm,
  stf_mcr and stf_qm a cycle); ``stf_fcm`` −1,345.7 (a free's ready on the other ports'
  valids; −912.0 into the bank steering); ``stf_sch_p0``/``_p1`` −1,502.5 / −1,490.7
  (the dequeue and the grant answer the queue heads, the storm state, stf_rd's port state
  and demand and the read-queue and ROB room in their cycle: registering either end moves
  the dequeue or the grant a cycle, or needs those inputs a cycle ahead from stf_cng,
  stf_rd and stf_buf); ``stf_qm_cnt`` −2,430.8 (``i_enq`` → ``o_cut_cells``),
  ``stf_qm_node_next`` −1,923.9 (``i_rd_node`` → ``o_addr``), ``stf_qm_wq_info``
  −1,449.7 (``i_lookup_node`` → ``o_lookup_data``), ``stf_qm_qstate0``/``1`` −1,451.5 /
  −1,391.8 (``i_deq_queue`` → ``o_deq_*``).
* Layout block size: ``stf_qm_wq_info`` 50,603 and ``stf_adm_q`` 41,536 standard cells,
  over a block's 40,000 — the INFO write rings with PREV in each entry (37,866 before the
  queue-cut walk) and ``stf_adm_q`` with its block-budget registers; each needs a further
  cut before its layout. Units of this tree's RTL (``make synth BUILD=reduced``, stopped
  after the units' synthesis, before stf_mcr, stf_csr, stf_fcm and the whole-design
  timing): ``stf_qm`` 201,308 (187,179 before the walk: the per-queue state 38,733 and
  38,499, the NEXT memory 30,768, the INFO rings above, ``stf_qm_llsum``'s 18,822 gone),
  ``stf_adm`` 92,464 (80,327; ``stf_adm_pg`` 39,969), ``stf_cng`` 29,536 (14,059: every
  WRED profile's verdict formed beside the profile lookup).
* Block budgets count from the clock at each block's flops — they assume a top-level
  clock tree that clocks every block's flops together, which is not built; its skew
  between blocks has no budget beyond the 20 ps hold margin. Counted from the port, the
  stf_csr counter lanes' hold repair stopped at the flow's buffer cap (layout notes,
  Block budgets).
* ``stf_rd_p0`` layout — detailed route out of its 7 GB cap, twice (on an earlier netlist
  and the earlier budgets).
* ``stf_lnk_mem_info_lo`` layout — detailed route out of its 10 GB cap, on a die cut to
  its macros (the earlier budgets).
* Glue blocks: none clean; ``stf_mcr_glue`` in trials — on the tables' final layouts the
  power grid fails (``PDN-0006``): the tables route on M7, where the glue's straps run.
* ``stf_mcr_glue`` on placement abstracts: WC setup −896.9 ps — the abstract's clock pin
  is the table's unbuffered clock net (401.6 fF).

Not run
-------

* ``make synth BUILD=reduced`` of this tree's RTL as a whole — stopped for time after the
  units' synthesis (stf_mcr, stf_csr, stf_fcm and the whole-design timing not reached);
  the whole-design figures are of the RTL before this tree's changes.
* Layout of the 10 blocks that fail setup before layout (Targets missed) — a layout cannot
  recover a path over by 1.3 … 2.4 ns; of ``stf_adm_q`` (over a block's cells).
* Layout of the blocks whose RTL changed here and that pass before layout: ``stf_rd_p0``,
  ``_p1``, ``stf_buf_xbar``, the four ``stf_lnk_mem`` blocks, ``stf_cng``, ``stf_csr_cq``
  and ``stf_csr_sweep`` (+10.9 … +415.8 ps before layout) — not run for time.
* Detailed route of ``stf_csr_pfc`` on this config (global route clean) — not run for time.
* Layout of ``stf_buf_bank`` (+227.9 ps before layout) — its detailed route needs about
  14 GB, more than a run may take on this machine (9 GB).
* Boundary paths between blocks after placement — no top-level run on the blocks'
  abstracts; before placement (``make synth BUILD=reduced``, the netlist before this tree's changes)
  the worst is +334.8 ps setup
  (``u_adm`` → ``u_fcm``) and −2.3 ps hold at BC (``u_buf`` → ``u_rd``'s ROB macros).
* Layout of the six glue blocks under these budgets — ``stf_mcr_glue``'s power grid fails
  on its sub-blocks' final layouts (above); the other glues' sub-blocks are not clean.
* Layout of the default build — not required (layout is of the reduced build); eleven of
  its blocks are over 40,000 cells (``make synth``: ``stf_qm_qstate0/1`` 112,509 and
  113,955, ``stf_adm_q`` 113,322, ``stf_csr_glue`` 100,227, …), so it would need more cuts.
* ``make gls`` of the default build (1,245,974 cells) — ``make gls`` runs the reduced
  netlist.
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

* A re-enabled port's held lossless frame — leaves its PG's buckets open, and the model
  then clears an ``o_pfc_xoff`` bit the block keeps (soak mixed_a 200014 failed on it
  before this tree's lag changes; it passes now, and the model is unchanged).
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
* Queue cut — exact for one bad word. A second uncorrectable INFO word met by the cut's
  walk ends it (counted in ``ECC_UNCORR``): the frames from there to the head keep P and
  HR, and the copies there never end (their packets keep SHARED, MC_USED and their
  entries).
* Queue cut time — the walk takes about 4 cycles a node as the INFO memory's
  lowest-priority reader, with no stated bound: a cut lossless queue's P and HR (so its
  XOFF) are released frame by frame over that time. A queue that breaks during a walk
  is cut after it: ``Q_CUT`` and its LEAKED come late, and frames it takes meanwhile are
  lost with it.
* Cut walk and lossless cut releases — not in the ``stf_qm`` formal harness, whose node
  words never carry an uncorrectable flag; checked by ``unit stf_qm`` and the cut tests.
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
