Stonefish-TM microarchitecture: unit contracts
===============================================

How the units of ``stf_top`` talk to each other. Records are the ``stf_pkg`` types; the
port lists are in each unit's file. Cycle numbers below are relative to the ingress
handshake of a beat at cycle 0 (skid FIFO empty) unless said otherwise. "Registered"
means the output comes from a flop of the producing unit.

.. contents::
   :local:

Ingress pipeline (stf_ing, stf_adm, stf_fcm, stf_buf)
-----------------------------------------------------

======  =====================================================================
cycle   what happens
======  =====================================================================
0       beat accepted into the skid FIFO (``o_tready`` registered)
1       beat leaves the skid FIFO; a first beat raises ``o_adm_req_valid``
        with ``adm_req_t`` (``o_evt.rx``)
2       ``stf_adm`` samples the state for the decision (U, Umin, SHFREE, XOFF,
        HR); ``stf_cng`` evaluation issued with U[q] of this cycle
5       ``i_adm_rsp_valid`` (= request + ``ADM_WAIT``); the beat is written:
        ``o_wr_valid`` with cell = pre-allocation head, link = pre-allocation
        next, ``o_pa_pop``; ``o_chg_valid`` with its ``charge_t``
6       ``i_chg_bucket`` for that charge; counters include it
6       last beat: EOP checks done; good unicast: ``o_enq_valid``; good
        multicast: ``o_mc_job_valid``; bad: ``o_rel_valid`` with the frame's
        tallies, ring frees start (``o_free_valid``, one a cycle)
======  =====================================================================

* The beats of a frame dropped at SOP are discarded at cycle 5 (no write, no charge).
* A non-last beat needs both pre-allocation entries valid; a last beat needs the head.
  Otherwise the frame is truncated there (no more writes) and dropped ``NO_CELL`` at EOP.
* A giant frame stops writing after 72 cells.
* A MIN-only frame (``adm_rsp_t.min_only``) whose cell is answered ``BKT_SHARED`` at
  cycle 6 writes nothing more: the next beat, in stage 5 in that same cycle, is already
  refused, so the frame stores exactly one SHARED cell; ``DT_LIMIT`` at EOP (after a
  malformed ``tkeep``, before ``NO_CELL``).
* ``charge_t.headroom`` carries ``adm_rsp_t.headroom`` (lossless frame admitted in XOFF)
  on every cell of the frame.
* ``o_pa_hold`` is high while the pipe has a frame in progress or a beat in the skid FIFO
  or the admission wait, and for 8 cycles after; when it is low ``stf_fcm`` may return
  the pipe's pre-allocated cells and must refill both entries within 4 cycles of it
  rising again.
* ``o_tready`` falls when: not ``i_init_done``, ``IG_EN`` of the pipe clear (at a frame
  boundary), skid FIFO (2 beats) full next cycle (this cycle's push and pop counted),
  rollback ring above ``RING_DEPTH − 80``, or ``i_qm_near_full``.
* ``o_held_cells``: cells written for the frame in progress plus cells in the rollback
  ring not yet freed. A handoff (enqueue, job, free) moves a count in the same cycle as
  the receiver's.

stf_adm timing
~~~~~~~~~~~~~~

* Counter registers update at the end of the cycle of a charge or release; the value is
  visible the next cycle. SHFREE is a register computed from the counters with a lag of
  ``SHFREE_LAG = 2`` cycles.
* Charges of the two pipes in the same cycle: pipe 0's is applied first (pipe 1's bucket
  sees pipe 0's charge when both go to the same queue or PG).
* ``o_chg_bucket[p]`` is registered, valid the cycle after ``i_chg_valid[p]``.
* XOFF(i,g) is a register computed from the counters of the previous cycle;
  ``o_pfc_xoff`` is that register. A lossless frame's bucket is the XOFF that its SOP
  decision samples in cycle 2 (the same sample as the ``HEADROOM`` test), returned as
  ``adm_rsp_t.headroom`` and carried on each charge.
* ``adm_rsp_t.min_only``: a lossy unicast frame admitted with U − Umin ≥ alpha × SHFREE
  because Umin < QMIN.
* Releases (``release_t``) arrive from stf_ing (rollback, at cycle 6 after the last beat),
  stf_rd (the cycle after the last egress beat's handshake), stf_mcr (a whole packet, on
  ``MC_REL_LANES`` lanes, at a fixed lag from its completion: Multicast below), stf_qm
  (queue cut). All are applied in the cycle they arrive.
* Leaks (``i_leak_valid``/``i_leak_cells`` from stf_qm, stf_rd ×2, stf_mcr, stf_fcm) add
  to LEAKED in the cycle they arrive; stf_qm reports a cut's cells the cycle before its
  release, stf_rd a cut frame's unread cells the cycle after the bad link returns (before
  its release at the last sent beat), stf_fcm a discarded free cell a cycle after the
  uncorrectable read.
* ``i_reclaim_cells`` (RECLAIM from stf_mcr) is registered; the part above
  ``RECLAIM_ALLOW`` enters SHFREE a cycle later. ``o_status`` carries RECLAIM and its
  peak.
* Copy checks: ``i_cpy_valid`` at cycle c → ``o_cpy`` at c+1; an ``ok`` copy adds its
  ``ncells`` to U[q] at c+1 (visible at c+2; a check at c+1 does not see it). ``o_cpy.ecn``
  is stf_cng's mark for the same check.
* A lossless release takes HEADROOM of its PG as it stood at the start of the cycle: a
  HEADROOM cell charged in the same cycle stays in HR. Releases of one cycle to one PG
  together take min(HR, their cells).
* SHARED_USED, MC_USED, LL_USED, HR_USED and MIN_RSV are totals kept one cycle behind
  the per-queue and per-PG counters. The SOP decision reads HR_USED and MC_USED in cycle 3,
  where they hold the cycle-2 values; the LL_FLOOR term of XOFF adds the pending cycle, so
  the lags above hold. ``o_status`` shows the totals one cycle after the counters.
* QMIN: the accounting uses a shadow copy, max(QMIN, Umin), updated one queue a cycle. A
  lowered QMIN applies at once to the MIN bucket and the SOP test; a raised one applies,
  and MIN_RSV (the sum of the shadows) follows either change, 3 cycles after ``cfg_t``
  changes (one cycle more per further queue changed at once). For a queue above a lowered
  QMIN, the shadow follows each MIN release 3 cycles late, so SHFREE is briefly low by up
  to those cells.
* U of a multicast queue is kept wider than ``cnt_t`` (alpha up to 8 lets copies pass
  NUM_CELLS); ``o_qdepth`` and the stf_cng depth saturate.

Egress (stf_qm, stf_sch, stf_rd, stf_buf)
-----------------------------------------

* ``o_q_ready[q]`` (registered): queue nonempty and its head ``info_t`` in ``o_q_head[q]``
  is valid. An enqueue to an empty queue makes it ready within 2 cycles.
* ``i_deq_valid[p]`` with ``i_deq_queue[p]`` only for a ready queue of pipe p's ports. The
  job (``qentry_t`` of the head) is ``o_job_valid[p]`` the next cycle. ``o_q_ready[q]``
  is low in the cycle after a dequeue of q unless the new head is already known.
* ``stf_sch`` dequeues for a port only when ``i_rd_need_job`` is high for it (the
  port has no frame, or its current frame has issued its last cell read).
* Grants: ``o_grant_valid``/``o_grant_port`` to stf_rd. A grant needs ``i_rd_can_issue``,
  two credits left, or one for the read that ends a frame cut by a disable
  (``i_rd_stop``), none for a drain read; a ROB slot (except drain); and room: the pipe may hold at most
  ``RQ_PER_PIPE`` reads in bank b's queue counting those in transit; ``i_rq_used`` is the
  pipe's entries queued in each bank at the start of the cycle.
* ``stf_buf`` accepts every read; per pipe it issues at most one cell read a cycle (oldest
  first among banks not being written) so ``o_rsp_valid[p]`` is at most one a cycle.
  Read data and corrected link return ``LINK_RD_LAT + 1`` cycles after the bank op.
* ``stf_rd`` frees a unicast cell when its read returns (valid/ready to stf_fcm port p) and
  raises ``o_rel_valid`` the cycle after the last egress beat's handshake.
  ``o_cpy_done_valid`` (with the copy's ``pkt`` and node, kept in the ROB slot) is high in
  the same cycle as the copy's ``REL_COPY`` on ``o_rel``: the cycle after the last sent
  beat's handshake (a copy cut by a bad link word ends at its cut beat), or, for a
  drained copy, when its release leaves the drain FIFO. Every read of the copy is back by
  then, so stf_mcr may free its cells.
* Port disabled while a frame is being sent (``PORT_EN`` seen by stf_rd, one port a cycle,
  with drain FIFO room): the frame's newest ROB slot, if not yet in the egress register,
  becomes its last sent beat (``tlast``, ``tuser.err``, full ``tkeep``, no release);
  otherwise its next cell is read on the send path (credit, ROB slot) as that beat, or,
  when that cell is its last, the frame finishes whole. The rest are drain reads; the
  release goes out after the last cell's free. A frame with no cell read drains whole.

Bank schedule (stf_buf, stf_lnk)
--------------------------------

Each bank does one operation a cycle, in this priority: a cell write (never waits), else
the oldest queued read of the pipe chosen for that bank, else a link-only read of the
reclaim walker (``o_lr_ready`` high in the cycle it is taken). The link RAM of the bank
(``o_lk_*`` to stf_lnk) is accessed in the same cycle at the same row; stf_lnk returns the
corrected link ``LINK_RD_LAT`` cycles later with ``o_lk_uncorr``.

Node memories (stf_qm, stf_lnk)
-------------------------------

NEXT and INFO words are in ``NODE_BANKS`` single-port banks, bank = node id low bits,
address = node id high bits. Read data is corrected and valid ``NODE_RD_LAT`` cycles after
the read. stf_qm posts writes in per-bank write queues and forwards a queued word to a
read of the same address; ``o_near_full`` rises while any write queue has fewer than 8
free entries.

Free-cell manager (stf_fcm)
---------------------------

* ``o_pa_head``/``o_pa_next`` per pipe are registered. ``i_pa_pop[p]`` in cycle c: in c+1
  the head is the old next and the next is a new allocation (valid unless no allowed bank
  has a free cell). The banks held by the two pipes' entries are disjoint at all times.
* Free ports: 0/1 from stf_rd, 2/3 from stf_ing with stf_mcr taking port 2/3 in a cycle
  stf_ing does not use it. ``o_*_free_ready`` is combinational from registered state;
  a refused free is held by its source.
* ``o_init_done`` rises when every bank's free list is built.

Multicast (stf_mcr)
-------------------

* ``o_job_room`` (registered): room for one job from each pipe in the job FIFO and the
  packet table. stf_ing checks it at EOP.
* Copy enqueues (``o_cpy_valid``, ``i_cpy_ready``) carry a copy node id
  ``NUM_CELLS + k`` and the packet's ``info_t`` with ``mc`` set and ``pkt`` = table index.
* Refcount = copies that pass + 1; the extra reference is dropped at the job's last pair
  in S3. A packet whose count reaches zero releases its whole charge at once: ``REL_MC``
  with its cells, ``src`` and ``tc``, on a fixed lane of ``o_rel`` per source, so no
  arbitration moves it: lane 0 replication, lane 1 + p completions from stf_rd p. When a
  completion and the end of replication meet on one packet, the completion's lane takes
  it. Completions read the packet's release from a release table (one copy per lane,
  written at job start; a job start waits while its posted writes are at their mark) in
  the cycle of their refcount update.

  ======  ===============================================  ==============================
  cycle   completion, lane 1 + p (c: ``i_done_valid[p]``,   replication end, lane 0 (c: S3
          the copy's ``REL_COPY`` at stf_adm)               of the job's last pair)
  ======  ===============================================  ==============================
  c       completion registered                            refcount update, zero
  c + 1   refcount update, zero; release table read        release staged, RECLAIM +=
  c + 2   table data                                       ``REL_MC`` at stf_adm
  c + 3   padding
  c + 4   release staged, RECLAIM += cells
  c + 5   ``REL_MC`` at stf_adm (``MC_REL_LAG``)
  ======  ===============================================  ==============================

* No-copy packet (every copy suppressed or refused), with an empty job FIFO and no stall,
  counted from its last ingress beat accepted at cycle 0: job at stf_mcr 6, job start 7,
  first pair in S0 8, last pair in S0 7 + k (k = ⌈n/2⌉ pairs for n bitmap ports), its S3
  10 + k, ``REL_MC`` at stf_adm 12 + k, counted by the counters from 13 + k. A SOP decision
  samples at t + 2 for a first beat at t, so it sees the release when 13 + k ≤ t + 2:
  ``MC_NOCOPY_LAG = 11 + ⌈n/2⌉`` (12 for two ports, 19 for sixteen). Stalls (output queue
  full, copy nodes, posted-write queues) and jobs ahead in the FIFO make it later.
* The released packet then goes to the reclaim walker, which only frees cells (free ports
  2/3) and moves no accounting. A walk stopped by an uncorrectable link word reports the
  unread rest on ``o_leak_valid``/``o_leak_cells`` (to LEAKED) the cycle after it is seen.
* ``o_reclaim_cells`` (RECLAIM, a register): + a packet's cells in the cycle its
  ``REL_MC`` reaches stf_adm, − 1 per walker free accepted by stf_fcm, − a leak report's
  cells. stf_adm's RECLAIM term then follows the release by as many cycles as its
  SHARED_USED. ``o_held_cells``: cells of every job taken and not yet freed or leaked, so
  RECLAIM ≤ ``o_held_cells``.

Configuration and events (stf_csr)
----------------------------------

``cfg_t`` is registered in stf_csr and fans out to every unit. Event records are pulses
sampled by stf_csr every cycle; counters in stf_csr count them.

RAMs and macros (stf_ram_sp, stf_ram_tp)
----------------------------------------

Under ``SYNTHESIS`` the wrappers map an array of more than 4,096 bits onto ASAP7 macros;
smaller arrays stay flops. ``stf_ram_sp`` tiles one ``fakeram7_*`` macro type in depth
and width (``stf_ram_macro`` holds one macro): it takes the type of least placement cost,
that is the LEF outline grown by the 2 µm halo plus 1,000 µm² a macro (power ring, pin
escape) plus the read mux of a depth tiling. A depth tiling registers the tile of the last
read and muxes the tiles' outputs; the macro's access (218 ps) leaves the read in the same
cycle, so the read latency stays one cycle. ``stf_ram_tp`` tiles ``fakeregfile_128x64``
(1R1W, write mask tied on). The macros are Liberty black boxes (stubs in ``syn/macros``).
The synthesis view relies on the macro's output holding its last read while the macro is
not enabled, as a compiled SRAM does; the platform's one-port models drive X there.

Default build (``make synth``: macros by type in the report):

=======================================  ===========  ====  ==================  ==========
array                                    rows × bits  inst  macro               macros
=======================================  ===========  ====  ==================  ==========
``stf_buf`` data bank                    2048 × 1024  8     fakeram7_256x256    8 × 4 each
``stf_fcm_bank`` free list               2048 × 16    8     fakeram7_2048x39    1 each
``stf_lnk`` link                         2048 × 20    8     fakeram7_2048x39    1 each
``stf_lnk`` NEXT                         2560 × 21    8     fakeram7_2048x39    2 × 1 each
``stf_lnk`` INFO                         2560 × 62    8     fakeram7_2048x39    2 × 2 each
``stf_mcr`` packet table                 512 × 21     2     fakeram7_256x32     2 × 1 each
``stf_mcr_map`` node map                 1024 × 5     8     fakeram7_2048x39    1 each
``stf_mcr_rc`` release table             512 × 14     4     fakeram7_256x32     2 × 1 each
``stf_mcr_pool`` packet pools            128 × 36     2     fakeram7_128x64     1 each
``stf_mcr_pool`` node pool               1024 × 48    1     fakeram7_2048x39    1 × 2
``stf_mcr_pool`` zero pool               256 × 40     1     fakeram7_128x64     2 × 1
total                                                       346: 256 of 256x256, 74 of
                                                            2048x39, 12 of 256x32, 4 of
                                                            128x64
=======================================  ===========  ====  ==================  ==========

Reduced build (4,096 cells): data banks 1024 × 1024 on 4 × 4 fakeram7_256x256 each (64);
free lists and link 1024 × 15 / 18 on one fakeram7_2048x39 each (8); NEXT 640 × 19 on
3 × 1 fakeram7_256x32 (24); INFO 640 × 59 on 5 × 1 fakeram7_128x64 (40); node maps
256 × 4 in flops; the ``stf_mcr`` tables as in the default build (node pool 256 × 40 on
2 × 1 fakeram7_128x64): 154 macros.
