Stonefish-TM microarchitecture: unit contracts
===============================================

How the units of ``stf_top`` talk to each other. Records are the ``stf_pkg`` types; the
port lists are in each unit's file. Cycle numbers below are relative to the ingress
handshake of a beat at cycle 0 unless said otherwise. "Registered"
means the output comes from a flop of the producing unit.

.. contents::
   :local:

Ingress pipeline (stf_ing, stf_adm, stf_fcm, stf_buf)
-----------------------------------------------------

======  =====================================================================
cycle   what happens
======  =====================================================================
0       beat accepted into the skid register (``o_tready`` registered)
1       beat in the skid register; a first beat raises ``o_adm_req_valid``
        with ``adm_req_t`` (``o_evt.rx``)
2       ``stf_adm`` samples the state for the decision (U, Umin, SHFREE, HR);
        ``stf_cng`` evaluation issued with U[q] of this cycle
3       ``stf_cng`` verdict (registered) at stf_adm; XOFF of the frame's PG read
        from the register, which now holds XOFF of the cycle-2 counters
5       ``i_adm_rsp_valid`` (= request + ``ADM_WAIT``); the beat is written:
        ``o_wr_valid`` with cell = pre-allocation head, link = pre-allocation
        next, ``o_pa_pop``; ``o_chg_valid`` with its ``charge_t``
6       ``i_chg_bucket`` for that charge; counters include it
6       last beat: EOP checks done; good unicast: ``o_enq_valid``; good
        multicast: ``o_mc_job_valid``; bad: ``o_rel_valid`` with the frame's
        tallies
7       bad last beat: ring frees start (``o_free_valid`` from registers, one a
        cycle)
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
* A unicast frame's tallies (``info_t.cnt_a`` at enqueue; ``release_t.ncells`` and
  ``cnt_a`` at rollback): the cells written, and of those the cells answered ``BKT_MIN``
  (lossy) or ``BKT_HEADROOM`` (lossless). stf_adm and stf_qm read ``cnt_a`` of lossy
  frames only, as a lossless release takes HEADROOM first by its cells; ``tb_stf_ing``
  checks both kinds.
* ``o_pa_hold`` is high while the pipe has a frame in progress or a beat in the skid
  or the admission wait, and for 8 cycles after; when it is low ``stf_fcm`` may return
  the pipe's pre-allocated cells and must refill both entries within 4 cycles of it
  rising again.
* ``o_tready`` falls when: not ``i_init_done``, ``IG_EN`` of the pipe clear (at a frame
  boundary), rollback ring above ``RING_DEPTH − 80``, or ``i_qm_near_full``. The skid is
  one register loaded every cycle: nothing behind it stalls (stage 1 moves on every
  cycle), so it never holds more than the beat taken the cycle before, and a beat taken
  in the cycle ``tready`` falls always fits. A FIFO there (a second entry, or a RAM with
  its read cycle) would hold nothing more.
* ``o_held_cells``: cells written for the frame in progress plus cells in the rollback
  ring not yet freed. A handoff (enqueue, job, free) moves a count in the same cycle as
  the receiver's.
* The rollback ring (``RING_DEPTH`` cell pointers) is a ``stf_ram_tp`` read every cycle
  at the next cycle's free pointer; a write to that row in the read's cycle is forwarded
  from a register, so ``o_free_cell`` is the entry at the free pointer in the same cycle
  as with the ring in flops.
  ``make synth-unit UNIT=stf_ing BUILD=reduced PIPE=0``: 17,682 standard cells (29,007
  with the two-beat skid FIFO in flops), one fakeregfile_128x64, worst slack +562.6 ps;
  ``BUILD=default``: 17,894, worst slack +540.2 ps.

stf_adm timing
~~~~~~~~~~~~~~

* Counter registers update at the end of the cycle of a charge, and at the end of the
  cycle after a release arrives (stf_adm_q and stf_adm_pg register the releases); the
  value is visible the next cycle. SHFREE is a register computed from the counters with a
  lag of ``SHFREE_LAG = 2`` cycles.
* Charges of the two pipes in the same cycle: pipe 0's is applied first (pipe 1's bucket
  sees pipe 0's charge when both go to the same queue or PG).
* ``o_chg_bucket[p]`` comes from flops (the registered charge and stf_adm_q's registered
  MIN choice), valid the cycle after ``i_chg_valid[p]``.
* XOFF(i,g) is a register computed from the counters of the previous cycle;
  ``o_pfc_xoff`` is that register. It is evaluated per lossless slot (below): P of the
  slot's TC, the slot's HR and the TC's thresholds, with the slot map of the previous
  cycle; a lossy TC's XOFF is 0. The SOP decision reads it in cycle 3
  (``stf_adm_pg`` ``o_sop_xoff``, the PG registered from cycle 2, beside the PG's HR of
  cycle 2 registered, ``o_sop_hr``), so it sees XOFF of the
  cycle-2 counters, the same sample as P and HR: charges of beats accepted up to
  ``t − 4``. A lossless frame's bucket is that XOFF (the same as the ``HEADROOM`` test's),
  returned as ``adm_rsp_t.headroom`` and carried on each charge. The read is a PG mux of
  the XOFF flops in cycle 3 beside the ``HR_LIMIT`` compare, not the threshold logic.
* ``adm_rsp_t.min_only``: a lossy unicast frame admitted with U − Umin ≥ alpha × SHFREE
  because Umin < QMIN.
* Releases (``release_t``) arrive from stf_ing (rollback, at cycle 6 after the last beat),
  stf_rd (the cycle after the last egress beat's handshake), stf_mcr (a whole packet, on
  ``MC_REL_LANES`` lanes, at a fixed lag from its completion: Multicast below), stf_qm
  (queue cut). Each is registered at the counter blocks' inputs and applied the cycle after
  it arrives; the SHARED and multicast sums register their operands likewise.
* Leaks (``i_leak_valid``/``i_leak_cells`` from stf_qm, stf_rd ×2, stf_mcr, stf_fcm) add
  to LEAKED in the cycle they arrive, and SHFREE takes LEAKED a cycle later, as the
  releases; stf_qm reports a cut's cells the cycle before its
  release, stf_rd a cut frame's unread cells the cycle after the bad link returns (before
  its release at the last sent beat), stf_fcm a discarded free cell a cycle after the
  uncorrectable read.
* ``i_reclaim_cells`` (RECLAIM from stf_mcr) is registered; the part above
  ``RECLAIM_ALLOW`` is registered again and enters SHFREE a cycle later. ``o_status`` carries RECLAIM and its
  peak.
* Copy checks: ``i_cpy_valid`` at cycle c; U[q], alpha[q] and SHFREE of cycle c are
  registered with the request; at c+1 stf_cng points 2/3 from those flops and the U test;
  at c+2 stf_cng's verdict, and an ``ok`` copy's ``ncells`` go to U[q] (registered in
  stf_adm_q, visible at c+4; checks up to c+3 do not see it); ``o_cpy`` registered at c+3
  (``MC_CHK_WAIT`` − 1). ``o_cpy.ecn`` is stf_cng's mark for the same check.
* A lossless release takes HEADROOM of its PG as it stood at the start of the cycle: a
  HEADROOM cell charged in the same cycle stays in HR. Releases of one cycle to one PG
  together take min(HR, their cells).
* SHARED_USED, MC_USED, LL_USED, HR_USED and MIN_RSV are totals kept one cycle behind
  the per-queue and per-PG counters; SHFREE takes ``LL_POOL`` and ``HR_POOL`` registered. The SOP decision reads HR_USED and MC_USED in cycle 3,
  where they hold the cycle-2 values; the LL_FLOOR term of XOFF adds the pending cycle, so
  the lags above hold. ``o_status`` shows the totals one cycle after the counters.
* Release sums: the masked operands of the cycle's SHARED and multicast releases are
  registered; the cycle after they are summed into ``shared_rel_r`` and ``mc_rel_r``, as
  the counter blocks apply them; SHARED_USED and MC_USED take them the next cycle (the
  one-cycle trail above). Each sum is one multi-operand add of
  masked operands, summed unconditionally (a carry-save tree and one carry-propagate
  adder, not a chain of conditional adds):

  ================  ==============  ================================================
  sum               operand         taken when the port's release is
  ================  ==============  ================================================
  ``shared_rel_r``  ``+ ncells``    a lossy frame or cut of a unicast queue, or a
                                    multicast packet
  ``shared_rel_r``  ``- cnt_a``     a lossy frame or cut of a unicast queue (its MIN
                                    cells)
  ``mc_rel_r``      ``+ ncells``    a multicast packet
  ================  ==============  ================================================

  LEAKED sums its leak operands the same way.
* Counter tables. U, Umin, multicast U, P and HR are flops (``o_qdepth``, ``o_pg_p``,
  ``o_pg_hr`` and XOFF read every entry each cycle), updated by lanes, one per release
  port, not by a sum per entry. Each table is split in two banks by pipe: a PG by its
  ingress port, a queue by its egress port. A charge (+1 cell) is a per-entry increment;
  the two pipes' charges never share a PG, and both to one queue add 2.

  ===========  =====================  ====================================================
  table        per bank               lanes, first to last
  ===========  =====================  ====================================================
  P            PGs of the pipe        its stf_ing, stf_rd 0/1, stf_qm, stf_mcr 0-2 (−n)
  HR           2 lossless slots a     its stf_ing, stf_rd 0/1, stf_qm (lossless −n, HEADROOM
               port of the pipe       first)
  U, Umin      unicast queues         stf_ing 0/1, its stf_rd, stf_qm (−n; Umin −cnt_a)
  multicast U  multicast queues       copies 0/1 (+ncells), its stf_rd, stf_qm (−n)
  ===========  =====================  ====================================================

  A lane reads its entry (a mux of the bank) with the entry's increment. Lanes that hit
  one entry in a cycle form a group (``stf_adm_grp``): its first lane adds the cells of
  all of them, one adder at CNT_W + 1 bits (UMC_W + 1 for multicast), and only it writes.
  Each entry takes its group leader's result, else its own increment, else holds
  (``stf_adm_tab``, ``stf_adm_hr``); the charge increment, which comes late, is added per
  entry after that select. HR of a group: max(0, HR − its lossless cells) + its
  HEADROOM charge, and the group's take min(HR, cells) is registered into LL_USED and
  HR_USED (``split_take_r``). Every lane but stf_qm's carries one frame or packet, so its
  cells are summed at ``CCNT_W`` bits (``a_narrow``). One-cycle read-modify-write of flops
  on registered lanes: nothing is forwarded, and a release registered at a cut or reset is
  applied the cycle after (or cleared by the reset).
  Checked against the plain per-entry forms: ``a_p_sum``, ``a_hr_sum``,
  ``a_split_take_sum``, ``a_xoff_per_pg`` (stf_adm_pg), ``a_counter_sums``,
  ``a_min_choice`` (stf_adm_q), ``a_one_writer`` (each table).
* Lossless slots. ``LOSSLESS_TC`` has at most two bits and changes only while no cell is
  LOSSLESS or HEADROOM (configuration rules), so HR is 0 for a lossy TC and no HR is
  nonzero when the TCs move. HR is kept per port and slot (slot 0: the lowest lossless
  TC, slot 1: the other), ``ADM_HR_W`` = 10 bits: a HEADROOM frame is admitted with HR
  below ``HR_LIMIT`` (≤ 511) as its SOP sees it, which misses at most 3 cells of the pipe,
  and one frame (≤ 72 cells) is in progress a pipe. XOFF is evaluated per slot (P of the
  slot's TC by an 8:1 mux, one subtract P − HR for both the XOFF and the XON test, the
  slot's thresholds muxed once for all ports) into the per-PG XOFF register. The slot map,
  the slots' thresholds, ``LL_POOL`` and ``LL_FLOOR`` are registered in stf_adm_pg, so
  XOFF follows a threshold write a cycle later than a test per PG would (``a + 3``) and a
  ``LOSSLESS_TC`` write at ``a + 2``. ``o_pg_hr``
  expands the slots per PG through the previous cycle's slot map (every slot is 0 in a
  cycle whose map changed). Checked: ``a_ll_slots``, ``a_ll_change_empty``,
  ``a_hr_chg_lossless``, ``a_hr_lane_lossless``, ``a_slot_unused``, ``a_hr_bound``,
  ``a_sop_hr``.
* MIN room ≥ 1 and ≥ 2 (the second for both pipes' lossy charges to one queue) are
  computed per queue from QMIN − Umin and shadow − Umin, so a charge only selects its
  queue's bits; the choice is registered (``o_chg_min``).
  Reduced build with the block-budget registers (``make synth BUILD=reduced``, units'
  synthesis): 92,464 standard cells (``stf_adm_q`` 41,536, ``stf_adm_pg`` 39,969, the rest
  10,959; 80,000 budgeted);
  before them 80,441, worst slack +282.3 ps after ``repair_design``; 99,901 (``stf_adm_pg`` 51,186) with HR and XOFF per PG.
  ``BUILD=default`` not run with the lossless slots: 274,459 (``stf_adm_q`` 122,593,
  ``stf_adm_pg`` 112,229, the rest 39,637; 200,000 budgeted), +185.9 ps with HR and XOFF
  per PG.
* QMIN: stf_adm_q registers it, and the accounting uses a shadow copy, max(QMIN, Umin),
  updated one queue a cycle. A lowered QMIN applies to the MIN bucket and the SOP test
  the cycle after ``cfg_t`` changes; a raised one applies, and MIN_RSV (the sum of the
  shadows) follows either change, 4 cycles after (one cycle more per further queue changed
  at once). For a queue above a lowered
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
  Read data and corrected link return ``LINK_RD_LAT + 1`` cycles after the schedule.
* ``stf_rd`` registers a return's tag, flags, cell and link off its input and acts on
  them the cycle after (the return below); the data goes into its ROB slot on arrival.
  Read loop of a port: grant g, ``o_rd_valid`` g + 1, schedule g + 2 at the earliest,
  ``i_rsp_valid`` g + 5, return g + 6, next grant g + 7.
* ``stf_rd`` frees a unicast cell when its read returns (valid/ready to stf_fcm port p) and
  raises ``o_rel_valid`` the cycle after the last egress beat's handshake.
  ``o_cpy_done_valid`` (with the copy's ``pkt`` and node, kept in the ROB slot) is high in
  the same cycle as the copy's ``REL_COPY`` on ``o_rel``: the cycle after the last sent
  beat's handshake (a copy cut by a bad link word ends at its cut beat), or, for a
  drained copy, when its release leaves the drain FIFO. Every read of the copy is back by
  then, so stf_mcr may free its cells.
* Port disabled while a frame is being sent (``PORT_EN`` registered in stf_rd, so seen a
  cycle after the register changes; one port a cycle, the lowest, with drain FIFO room,
  waiting while a grant takes its port or drain room): the frame's newest ROB slot, if not yet in the egress register,
  becomes its last sent beat (``tlast``, ``tuser.err``, full ``tkeep``, no release);
  otherwise its next cell is read on the send path (credit, ROB slot) as that beat, or,
  when that cell is its last, the frame finishes whole. The rest are drain reads; the
  release goes out after the last cell's free. A frame with no cell read drains whole.
* The ROB data (``ROB_SLOTS`` × ``DATA_W``) is a ``stf_ram_tp``: written by the bank
  return at its tag, read at the head in the cycle the head loads into the egress
  register. The RAM's read register is the egress data register (held while ``tvalid``
  and not ``tready``, as the head is not read then), so the egress timing is that of a
  flop ROB: a beat the cycle after its load, one a cycle under ``tready``. A slot is read
  only once filled, two cycles after its write, so no read meets a write of its slot.
  ``make synth-unit UNIT=stf_rd BUILD=reduced PIPE=0``: 13,059 standard cells (83,799 in
  ``make synth BUILD=reduced`` with the ROB in flops), 16 fakeregfile_64x64, worst slack
  +873.4 ps.

PFC watchdog (stf_cng_wd, stf_adm, stf_sch, stf_rd)
---------------------------------------------------

``stf_cng_wd`` (in ``stf_cng``) keeps a 16-bit timer, the storm bit and the storm TC in
``QM_LL_SLOTS`` = 2 slots a port: slot s times queue ``TC_QMAP[t]`` of the s-th lossless TC
t in TC order (none when that queue is slot 0's). Only lossless heads are watched and
``LOSSLESS_TC`` has at most two bits, so no other queue needs a timer; a change of a slot's
queue (``ll_change``, from ``i_lossless_tc`` and ``i_tc_qmap`` registered again on
arrival) clears every slot in the cycle after it is seen, as clearing ``ENABLE`` does. ``W`` stays per queue
(and the head TC with it), so a slot's first cycle after a change already sees the ``W``
of its new queue. The interface specification ("PFC watchdog") gives the states and the
timing. ``make synth-unit UNIT=stf_cng BUILD=reduced``: 14,059 standard cells (18,109 with
a timer per unicast queue), worst slack +384.0 ps; ``BUILD=default``: 26,153, worst
slack +422.9 ps.

======================  =====================================================================
signal                  contract
======================  =====================================================================
``o_storm``             ``ucq_map_t``, registered; a queue's bit rises the cycle after its
                        DETECT-th tick, falls the cycle after its RESTORE-th (two cycles
                        after ``ENABLE`` clears). Stage A registers ``W`` and ``R`` from
                        ``i_pfc_pause``, ``o_q_ready`` and the cached head INFO; stage B
                        updates the timers at the tick.
``o_wd_evt``            ``wd_evt_t`` pulses with the storm bits' change (any queue);
                        stf_csr sets IRQ bits 8 and 9 from them. Entry and exit counts are
                        popcounts in groups of 16 slots, then their sum (2 cycles).
stf_adm ``i_storm``     sampled in SOP cycle 2 with U; ``WATCHDOG`` after
                        ``PORT_DISABLED`` in cycle 4.
stf_sch ``i_storm``     a stormed queue is not eligible and is out of the DWRR round; a
                        registered choice of a queue that entered storm is not dequeued.
                        Storm picker: round robin over the pipe's stormed ready queues,
                        picked a cycle ahead, dequeued through ``o_deq_*`` in a cycle with no
                        normal dequeue while ``i_wd_need_job``; ``o_job_wd`` comes with the
                        job (as ``o_job_drain``). ``o_wd_grant``: in a cycle with no normal
                        grant, ``i_wd_can_issue`` and room in ``i_wd_bank``'s read queue (the
                        in-transit count includes it); no credit, no ROB slot.
stf_rd drain context    ``stf_rd_wd``: one frame (``rd_wd_frame_t``) from its job to its last
                        return; ``o_wd_need_job`` while empty, ``o_wd_can_issue`` with its
                        next cell known, free-FIFO and drain-FIFO room. Reads carry ``cell_rd_t.wd``
                        (returned by stf_buf in ``cell_rsp_t.wd``), data dropped at the bank;
                        each cell is freed through the pipe's free FIFO; the release goes
                        through the drain-release FIFO after the last cell's free, as a
                        disabled port's drain, and ``rd_evt_t`` reports it with
                        ``drain_reason`` = ``DRAIN_WATCHDOG``, ``drain_queue`` and
                        ``drain_len``. A bad link word ends the frame there (the rest leaks).
======================  =====================================================================

Scheduler (stf_sch)
-------------------

* Inputs: only this pipe's queues, as ``[PPP][QA]`` (queue k of local port i: unicast
  k < QPP, then the two multicast queues), and of each head only ``len`` and ``tc``;
  ``i_storm`` as ``[PPP][QPP]``. ``stf_top`` slices ``o_q_ready``, ``o_q_nonempty`` and
  ``o_q_head`` of stf_qm per pipe; stf_cng gets ``ready``, ``lossless`` and ``tc`` of
  the unicast queues.
* ``i_port_en_nxt``: ``PORT_EN`` as it will stand in the next cycle (stf_csr's
  ``o_port_en_nxt``, from its flops: a ``PORT_EN`` write and its merged value are taken
  in the setup phase); stf_sch registers it, so the enable it uses equals
  ``cfg.port_en`` in every cycle and comes from a flop into the choice, the DWRR visit
  and the dequeue request.
* DWRR per port evaluates one queue a cycle, the one at the pointer ``dw_ptr_r``: its
  deficit is read from the port's deficit table (QA × 17 bits, a flop array, one read
  port addressed by the pointer register, one write port). In the round and head known:
  the head fits (choice) or the visit adds ``QUANTUM`` and moves the pointer on; out of
  the round: the pointer moves, in that cycle, to the next queue in the round (no
  deficit access). A DWRR dequeue is of the pointer's queue (the pointer stays on a
  choice, ``a_deq_at_ptr``), so its charge uses the same read; a visit needs the port
  active, which it is not in its dequeue cycle, so one write a cycle. The next cycle's
  read sees the write (no forwarding). SP choice, eligibility and the choice register
  are as before: choice at d − 1, dequeue at d.
* An SP queue that has frames but no known head (``i_q_nonempty`` high, ``i_q_ready``
  low while stf_qm loads the head after a dequeue), not stormed and with its shapers
  conforming, holds its port's choice as an eligible one would: no lower SP queue and no
  DWRR queue is chosen until its head is known or it empties, so the hold lasts the head
  load (``a_sp_order``). A DWRR queue in that state holds the pointer in the same way.

Shapers (stf_sch, stf_sch_shp)
------------------------------

One ``stf_sch_shp`` per ``stf_sch`` holds its pipe's buckets (queue bucket ``i × QA + k``,
then port bucket ``PPP × QA + i``), their registers and ``SHP_OVERHEAD``.

* ``o_conform[i][k]`` = (queue bucket unlimited or T ≥ 0) and the same for the port
  bucket, straight from the integer token flops. ``stf_sch`` ANDs it into ``q_elig`` and into the
  DWRR round mask through ``shp_ok = o_conform || !port_en``; a watchdog drain ORs its own
  term into ``shp_ok``.
* ``i_deq_valid`` with port, queue within the port and length: a dequeue that is not a
  drain (``stf_sch`` passes ``deq_any && port_en[deq_idx]``).

======  =====================================================================
cycle   dequeue at d; wheel slot s in stage A at cycle s (mod K)
======  =====================================================================
d       dequeue registered (stage 1)
d + 1   len + OVERHEAD; unlimited judged; a charge whose bucket is the slot in
        stage A folds into the refill's sums (K × RATE − charge, BURST −
        charge, BURST − K × RATE: three-operand, one carry-save level and one
        add), else goes to a charge lane
d + 2   refill lane: T > BURST − K × RATE selects BURST − charge, else T +
        (K × RATE − charge); the queue and port charge lanes subtract; the
        three lanes never write the same bucket; written at the end of d + 2
d + 3   the port's next choice sees the new T (``stf_sch`` holds the port for
        ``HOLD_CYCLES`` = 2 after a dequeue; ``a_charge_before_next_deq``)
======  =====================================================================

* Three adders per pipe on T (refill, queue charge, port charge) and stage A's sums; no
  adder per bucket. The wheel slot counter and a (port, queue, phase) counter run
  together, so stage A's meeting test is a small equality, not an index computation.

=================  ===================  ==============================================
state              where                lanes
=================  ===================  ==============================================
T integer (20 b)   flops, NB entries    refill write, queue-charge and port-charge
                                        writes (distinct buckets), reads: refill,
                                        charges, conform (sign), ``SHP_TOKENS``
T fraction (19 b)  ``u_frac``           wheel only: read at the slot in stage A,
                   stf_ram_tp, K rows   written with the refill in stage B
RATE (22 b)        ``u_rate``, K rows   written by the register; read by the wheel
BURST (18 b)       ``u_burst``, K rows  the cycle before stage A (slot + 1)
RATE, BURST        flops, NB entries    register copy: one decoded field write, read
                                        by the window only
unlimited flags    flops, NB            RATE = 0; conform, charges, wheel
=================  ===================  ==============================================

* A charge is whole bytes (len + OVERHEAD), so it never changes the fraction: only the
  wheel touches ``u_frac``, one read and one write a cycle on buckets K cycles apart.
  Until the wheel's first round after reset is complete the fraction reads as 0
  (T = BURST of reset, fraction 0).
* The wheel's RATE/BURST RAMs: a register write at the end of cycle w to the row read
  in w (the RAM returns the old word) is forwarded, so stage A at w + 1 uses it
  (``a_rb_slot_fresh``). A RATE row never written is not read (its bucket is unlimited
  and the refill uses BURST only); a BURST row never written reads the reset value
  (``burst_set_r``).
* The queue part of T takes two writes a cycle (a refill and a charge at one dequeue a
  cycle): a single-write table would have to stall the wheel, whose schedule
  (c ≡ b + 1 mod K) is specified. The fold of a charge into the refill of its own
  bucket keeps the lanes on distinct buckets (``a_lanes_distinct``).
* Registers answer in the request's ``setup`` cycle from ``i_csr_req.addr``
  (combinational mux), which is why the register copy and the integer T stay in flops;
  ``stf_sch`` registers the request before ``stf_sch_shp`` and the answer after it (CSR
  window protocol, Configuration and events); the field (RATE,
  BURST or TOKENS) is picked per bucket before the bucket mux. Writes apply at
  ``i_csr_req.wr``; the strobe merge reads the old field in the access phase. Both
  pipes store ``SHP_OVERHEAD``, pipe 0 answers.
* ``make synth-unit UNIT=stf_sch BUILD=reduced PIPE=0``: 22,009 standard cells
  (``stf_sch_shp`` 13,662; 29,408 and 20,913 with T, RATE and BURST all in flops), three
  fakeregfile_32x46, worst slack +308.1 ps. ``BUILD=default``: 56,956 (``stf_sch_shp``
  36,892; 75,666 and 55,487 before), three fakeregfile_128x64, worst slack +182.5 ps
  (−25.9 ps before, ``i_port_en`` to ``o_deq_queue``, fixed by forming the dequeue's
  queue id as an AND-OR of the granted port's choice). The RATE/BURST register copy is
  5,400 cells of ``stf_sch_shp`` (reduced).

Bank schedule (stf_buf, stf_lnk)
--------------------------------

Each bank does one operation a cycle, in this priority: a cell write (never waits), else
the oldest queued read of the pipe chosen for that bank, else a link-only read of the
reclaim walker. Both RAMs of the bank, the link RAM (``o_lk_*`` to stf_lnk) and the data
RAM, are driven from registers the cycle after the schedule; stf_lnk decodes the link
RAM's output without a register, so the corrected link (``o_lk_uncorr`` with it) meets
the data ``LINK_RD_LAT`` = 2 cycles after the schedule.

========  ===========================================================================
cycle     what happens (t: the schedule)
========  ===========================================================================
t − 1     a cell write enters the write stage (``i_wr_valid``, registered); a read is
          queued at t − 1 or before; a link-only read enters its lane's skid at t − 1
          or before
t         schedule: the staged write owns its bank; each pipe issues its oldest read
          among the other banks; link-only reads take what is left, lane 0 first
t + 1     link RAM and data RAM op of the same bank and row, from registers
t + 2     data RAM output and corrected link meet; registered
t + 3     ``o_rsp_valid`` / ``o_lr_rsp_valid`` (``LINK_RD_LAT + 1`` after the schedule)
========  ===========================================================================

* Link-only reads: each lane has a two-entry skid; ``o_lr_ready`` is registered (high
  while the skid's second entry is free), so a request is accepted at a cycle a and
  scheduled from a + 1, and a lane takes one a cycle while its banks are free. The link
  is read after the acceptance (a + 2 at the earliest), so the walker may free a cell
  only once its link has returned; ``a_lr_waiting_not_written`` checks that no write of
  the cell lands meanwhile.
* The write stage and the skids put every input of the schedule in flops. A
  cell is read only after its write was handed over, so no read of it issues while the
  write is staged (``a_rd_not_staged``, ``a_lr_not_staged``); a read and a write of one
  bank in one cycle give the bank to the write, the read stays queued with its age, and
  the pipe may issue another bank's read in that cycle.
* Every op of a bank moves by the same cycle, so a bank's reads and writes keep their
  order; the link and data banks' row, enables, write select and link word come from
  flops.
* Crossbars are AND-OR selects on one-hot registered sources: pipe to bank (write data)
  and bank to pipe (read data). Data flops have no enable; data is used only with its
  valid.

Layout blocks
~~~~~~~~~~~~~

A layout block is at most 40,000 standard cells and 16 macros. A unit past that is cut
along its hierarchy into sub-blocks, kept as modules in synthesis (``syn/keep_units.tcl``);
the unit less its sub-blocks (its top and any module not cut out) is a block too. Every
instance of a module that is cut out is a sub-block, one a block name unless the copies
are identical (``stf_buf_bank``).

* ``stf_buf_xbar`` (``u_buf.u_xbar``): write stage, read queues, schedule, both data
  crossbars, returns; no macros.
* ``stf_buf_bank`` (``u_buf.g_bank[b].g_slice[s].u_bank``): one data bank, or a width
  slice of one. Reduced: 1024 × 1024 on 16 fakeram7_256x256; default: two slices of
  2048 × 512 on 14 fakeram7_2048x39 each.
* ``stf_lnk_mem`` (``u_lnk.u_link``, ``u_next``, ``u_info_lo``, ``u_info_hi``): one SECDED
  memory or half of one. Link ``NUM_BANKS`` macros; NEXT 8 (reduced) or 16 (default);
  INFO in two halves of 4 banks, 8 or 16 macros each. The halves' error event is merged
  as for one memory, and the injector takes the lowest bank written over both. A memory
  reports the injector's hit from a flop, a cycle after the write; stf_lnk disarms at the
  write. NEXT and INFO register the decoded word (``NODE_RD_LAT`` = 2); the link memory
  does not (its op comes from stf_buf's registers).
* ``stf_adm_q`` (``u_adm.u_q``), ``stf_adm_pg`` (``u_adm.u_pg``): the queue and PG
  counter blocks; the rest of stf_adm (release sums, charges, copy checks, SHFREE, the
  SOP decision) is its glue.
* ``stf_qm_cnt`` (``u_qm.u_cnt``): queued-cell counts.
* ``stf_qm_node_next`` (``u_qm.u_next``): the NEXT memory seen from stf_qm: write
  staging, its write rings (``stf_qm_wq``), read channels, bank arbitration, forwarding.
* ``stf_qm_wq_info`` (``u_qm.u_info.u_wq``): the INFO memory's write rings; the rest of
  that ``stf_qm_node`` is in the glue, as the whole instance is 46,245 cells.
* ``stf_qm_qstate0``, ``stf_qm_qstate1`` (``u_qm.g_qstate[h].u_qstate``, ``stf_qm_qstate``):
  the per-queue state of the first and second half of the queues (head, successor and
  tail node, head and successor tags, head INFO, fetch states) and its next-state logic. Each block takes every
  enqueue, dequeue, fetch and cut event and keeps its own queues'; its reads (the tail
  for the link stage, one or two frames and the successor for the dequeue, the head node
  for a picked fetch, the job's head) are AND-OR over its queues, zero for the other
  half's, and the glue ORs the two. No stage is added: every path keeps its cycle.
* ``stf_csr_ctr_eq<p>``, ``stf_csr_ctr_fq<p>`` (``u_csr.u_stats.g_pipe_lane[p].u_eq``,
  ``u_fq``): the event lanes, 4 and 5 macros each.
* ``stf_csr_cq`` (``u_csr.u_stats.u_cq``, its ``stf_csr_ctr`` inside), ``stf_csr_pfc``
  (``u_pfc``), ``stf_csr_sweep`` (``u_sweep``): the swept lanes. The register decode and
  access path, watermarks and ``stf_csr_errs`` stay in the glue.
* ``stf_mcr_rc_tbl<c>`` (``u_mcr.u_rc.g_tbl[c].u_tbl``, ``stf_ram_tp``): one release
  table, 8 fakeregfile_128x64; the rest of stf_mcr keeps 13 macros.
* ``stf_mcr_out`` (``u_mcr.u_out``, ``stf_fifo``): the copy-job output FIFO, flops only;
  cut out so that the default build's glue fits.

The glue of a unit is the block ``<unit>_glue`` (``stf_mcr_glue``): the unit's netlist with
each sub-block a black box, laid out with the sub-blocks as macros (Layout, Glue blocks).

Reduced build, from ``make synth BUILD=reduced`` (``syn/synth_report.py``, Layout
blocks); stf_qm's rows from ``make synth-unit UNIT=stf_qm BUILD=reduced`` with the
per-queue state split (``make synth`` not run on it):

========================  ===============  ==============================================
block                     cells, macros    glue of the unit (cells, macros)
========================  ===============  ==============================================
``stf_adm_q``             29,863, 0        stf_adm: 13,635, 0
``stf_adm_pg``            36,943, 0
``stf_qm_cnt``            25,068, 0        stf_qm: 14,698, 0
``stf_qm_node_next``      25,721, 0
``stf_qm_wq_info``        37,866, 0
``stf_qm_qstate0``        32,171, 0
``stf_qm_qstate1``        32,833, 0
``stf_csr_ctr_eq0``       4,963, 4         stf_csr: 38,651, 0
``stf_csr_ctr_fq0``       6,080, 5
``stf_csr_ctr_eq1``       4,964, 4
``stf_csr_ctr_fq1``       6,036, 5
``stf_csr_cq``            13,467, 5
``stf_csr_pfc``           8,085, 2
``stf_csr_sweep``         17,313, 1
``stf_mcr_rc_tbl0``       252, 8           stf_mcr: 28,413, 13
``stf_mcr_rc_tbl1``       252, 8
``stf_mcr_out``           7,130, 0
========================  ===============  ==============================================

The stf_mcr rows are of ``make synth-unit UNIT=stf_mcr BUILD=reduced`` with ``u_out`` cut
out (the same cells as ``make synth``'s stf_mcr, which had kept ``u_out`` as a module by
size already; its glue was 35,543 cells with ``u_out`` in it).

stf_qm's glue (``make synth-unit UNIT=stf_qm BUILD=reduced``) is its top (2,417 cells:
the link stage, the fetch channel registers, jobs, the count lanes' registers, held
cells and the joins), the INFO ``stf_qm_node`` logic outside its rings (8,080), the four
head-fetch arbiters (2,340) and ``stf_qm_cut`` (1,861). Before the split its top alone
was 58,718 cells and the glue 71,327 (over, ``make synth BUILD=reduced``); the two
halves were estimated at 25,000–28,000 cells each from their flops (105 a queue, 24
queues a half) and are 32,171 and 32,833. The unit grows by 9,484 cells to 187,179: the
halves and the top are 67,421 cells where the top was 58,718, probably as each read is
now an AND-OR with a queue compare per queue in each half, where it was one index mux
over all queues. WC setup slack +353.9 ps (+358.5 before), BC +1,026.1, hold +95.5 /
+47.4 ps. Each half has 2,261 port bits, 1,248 of them the head INFO of its queues
(``o_q_head``). Default build not run: a half there holds 80 queues, not 24.

Default build: only ``make synth-unit UNIT=stf_mcr BUILD=default`` was run. Its release
tables are 270 cells and 8 macros each, ``stf_mcr_out`` 7,896 cells, the glue 33,504
cells and 14 macros: within the limits (41,400 cells, 1,400 over, before ``u_out`` was cut
out). The other three units are not run in the default build. Cutting ``u_out`` out
leaves stf_mcr's netlist as it was in both builds (36,047 and 41,940 cells, the same
slacks as below): the flow had kept it as a module by size already.

Keeping the sub-blocks, ``make synth-unit BUILD=reduced`` of each unit (and ``UNIT=stf_mcr
BUILD=default``), before → after
(WC / BC setup WNS after ``repair_design``, 30 % port budgets on the unit's ports only):

================  ====================  ====================  ======================
unit              cells                 WC / BC setup ps      hold WC / BC ps (both)
================  ====================  ====================  ======================
stf_adm           80,441 → 80,441       +282.3 / +643.6 →     +95.6 / +46.2
                                        same (same netlist)
stf_qm            178,494 → 177,695     +358.5 / +1,041.9 →   +95.5 / +47.4
                                        +358.5 / +1,031.6
stf_qm, split     177,695 → 187,179     +358.5 / +1,031.6 →   +95.5 / +47.4
                                        +353.9 / +1,026.1
stf_csr           105,579 → 99,559      +729.8 / +839.7 →     +76.1 / +15.6
                                        +545.3 / +839.7
stf_mcr           35,789 → 36,047       +666.9 / +872.9 →     +50.2 / −0.6
                                        same
stf_mcr, default  41,660 → 41,940       +556.7 / +838.4 →     +49.9 / −0.7
                                        same
================  ====================  ====================  ======================

A module kept by name leaves the modules inside it to be flattened into it (the flow's
size-based keep no longer applies below it): ``u_next.u_wq`` in ``stf_qm_node_next``,
``u_cq.u_ram`` and ``u_pfc.u_ram`` in ``stf_csr_cq`` and ``stf_csr_pfc``, which shrink
by 740, 3,193 and 2,548 cells, and the RAM tile wrappers (``stf_ram_rf``) in the stf_csr
and release-table sub-blocks; the macros and the rest of the joined netlist of ``make
synth`` are as before. stf_csr's worst path now runs from an event lane's skid
(``u_fq``) into the CQ accumulators (``u_cq``), across two sub-blocks; such a path has no
port budget here, and in layout each block's ports take the block budgets of the layout
notes (Block budgets). stf_mcr gains 258 cells, the release tables' read muxes kept apart.
stf_mcr's −0.6 ps hold at BC is its refcount table's (known issues).

Standard cells and macros a block (``make synth-unit UNIT=stf_buf`` and ``UNIT=stf_lnk``,
``BUILD=reduced`` and ``BUILD=default``; worst slack after ``repair_design`` at WC with
the 30 % port budgets: stf_buf +626.1 / +475.2 ps, stf_lnk +1,161.6 / +1,115.6 ps):

==================  ================  ================
block               reduced           default
                    (cells, macros)   (cells, macros)
==================  ================  ================
``stf_buf_xbar``    19,518, 0         34,646, 0
``stf_buf_bank``    3,554, 16 (× 4)   1, 14 (× 16)
``u_link``          1,351, 4          3,073, 8
``u_next``          2,769, 8          3,775, 16
``u_info_lo``       3,708, 8          3,816, 16
``u_info_hi``       3,621, 8          4,851, 16
==================  ================  ================

No platform macro holds more than 79,872 bits, so a default bank (2 Mbit) does not fit
16 macros whole: fakeram7_2048x39 takes 27 tiles, fakeram7_256x256 32, fakeram_256x128
64; hence the two slices (``BANK_SLICES`` in stf_buf, 1 Mbit a slice at most).

Node memories (stf_qm, stf_lnk)
-------------------------------

NEXT and INFO words are in ``NODE_BANKS`` single-port banks, bank = node id low bits,
address = node id high bits. Read data is corrected and valid ``NODE_RD_LAT`` cycles after
the read. stf_qm posts writes, per node memory, in one ring per enqueue source (unicast
pipe 0, pipe 1, copy 0, copy 1; ``QM_WQ_DEPTH`` = 16 entries, one push a cycle; its two
oldest entries may drain, in any order) and forwards a queued word to a read of the same
node. An enqueue behind a queued frame writes NEXT of the tail and INFO of its node; one
that heads an empty queue writes neither. A unicast frame's ``info_t.head`` is its node
id: the unicast rings do not store it.

======  ======================  ==========================================  ==========
word    written at              fields                                      bits (default / reduced, with SECDED)
======  ======================  ==========================================  ==========
NEXT    enqueue behind the      successor node; its tag: a copy's ``pkt``,  31 / 29
        tail, for the tail      a unicast frame's src, tc, lossless and
                                headroom (``qm_tag``)
INFO    enqueue behind the      ``info_t``; PREV, the tail it was linked    78 / 73
        tail, for the node      behind
======  ======================  ==========================================  ==========

Both fit the fakeram7_2048x39 tiles the memories had (NEXT one 39-bit tile wide, INFO
two): no macro is added. The INFO memory has a third, low-priority reader, the cut walk:
it takes a bank the two channels leave, with the same write-ring forwarding.

* A push supersedes every queued write of the same node (a node freed and reused while
  its old write still waits): at most one live entry per node, so forwarding takes it
  and an old word never lands after a new one. Drained and superseded entries leave the
  front of the ring, up to two a cycle.
* Each bank does one operation a cycle, in this order: the head of a ring holding more
  than ``QM_WQ_URGENT`` = 2 entries (more than 6: ahead of every read; else ahead of a
  read that was not refused in the last cycle); a read; another ring head; the second
  entry of a ring. Rings of one bank in a rotating order.
* ``o_near_full`` (registered) is high in cycle c while a ring holds more than 6 entries
  (fewer than ``QM_WQ_NEAR_FREE`` = 10 free), counting the writes of enqueues up to
  c − 2 and the RAM writes up to c − 1. ``o_cpy_ready`` is low in exactly those cycles.
  stf_ing still enqueues in the cycle ``o_near_full`` rises and in the 6 after
  (``o_tready`` registered, enqueue 6 cycles after the last beat).
* Worst case for one ring, with nothing drained: a unicast enqueue in e needs
  ``o_near_full`` low in e − 7, so the ring held at most 6 entries then; the writes of
  the enqueues of e − 8 … e land in e − 7 … e + 1: 6 + 9 = 15 ≤ 16. A copy ring takes a
  copy only while it holds at most 6: 8. ``dv/unit/stf_qm/wq_bound.py`` searches every
  sequence the contract allows and finds the same worst levels.
* Rate: with two copies offered every cycle and unicast at 70 % a pipe to random banks,
  both pipes dequeueing, the rings take at least 98 % of the copies and ``o_near_full``
  is high in at most 2 % of the cycles (``unit stf_qm:qm_rate``).

Queue counts and cut (stf_qm_cnt, stf_qm_cut)
---------------------------------------------

stf_qm keeps the frame count of no queue: one frame is ``nonempty`` with no successor
(``NS_NONE``), two is a successor equal to the tail (exact while the queue is ready). For
the cut it keeps, per queue, the queued cells only (stf_adm's U also holds frames still
arriving and frames in stf_rd):

========  =========  =============================================  ====================
count     queues     cells of                                       cut uses it for
========  =========  =============================================  ====================
lossy     all        queued frames and copies, not lossless         lossy release ncells
min       unicast    ``cnt_a`` of queued lossy frames               release ``cnt_a``
ll        unicast    queued lossless frames                         leak and the walk's
                                                                    end (lossy + ll)
========  =========  =============================================  ====================

* Lanes, each one record a cycle, registered: unicast enqueues E0, E1, copies C0, C1, and
  the jobs J0, J1 (the dequeues of the cycle before). A queue meets at most three (E0, E1
  or C0, C1, and its pipe's job). Each lane reads its queue's counts, adds the deltas of
  every lane on the same queue (same-index merge) and the first lane on a queue writes
  it back; a job lane reads only its pipe's queues.
* Cut of q at T: the counts of q with T − 1's lanes are captured at T, with q's head node
  H, its tag and its tail; at T + 1 q is written with 0 plus the lanes of T (its enqueues
  of the cut cycle stay).
* A NEXT or INFO word is read only for the head H (INFO of H, NEXT of H), so every node
  behind H was enqueued behind another: its INFO (with PREV) is good, and H's tag, taken
  from NEXT of its predecessor or from its enqueue, is kept per queue with the head.

=========  =====================================================================
cycle      (cut of q at T)
=========  =====================================================================
T + 1      lossy release: U, Umin, SHARED of the lossy sum (``REL_CUT``); a unicast
           queue's cells (lossy + ll) to LEAKED
walk       from the tail back by PREV, one INFO read at a time (about 4 cycles a
           node) until PREV is H; each node: lossless frame ``REL_CUT`` (U, P, HR),
           lossy frame ``REL_CUT`` with ``p_only`` (P), copy a completion
           {pkt, node} to stf_mcr (held until ``i_cpl_ready``)
head       H from its tag, its cells the captured total less the walked cells
=========  =====================================================================

* A copy's completion takes a completion lane of stf_mcr that stf_rd leaves idle (one
  held at a time): its node returns to the copy pool, its C[q] falls and its packet
  completes with its last copy, so the reclaim walker frees its cells. U[q] of the copies
  went with the lossy release.
* One queue is walked at a time; another broken queue waits in the registered pick.
* Walk bound (``stf_qm_cut`` assertions): the walked cells stay below the captured cells
  before H, and H keeps 1 … 72 cells; H's release makes them equal. The cut is exact for
  one bad word; a second bad INFO word met by the walk ends it (counted in
  ``ECC_UNCORR``), and the frames from there to H keep P and HR (copies: their packets).
* Synthesis, measured before the cut walk, with the lossless per-port sums it replaced
  (18,822 cells reduced, 78,995 default, and the default build's worst path, +71.2 ps):
  ``make synth-unit UNIT=stf_qm BUILD=reduced`` 187,179 standard cells (per-queue state
  32,171 and 32,833, INFO memory 45,946, NEXT memory 25,721, ``stf_qm_cnt`` 25,068, top
  2,417, ``stf_qm_cut`` 1,861, arbiters 4 × 585), worst slack +353.9 ps after
  ``repair_design``; ``make synth`` (default) 482,392 (per-queue state 112,509 and
  113,955, ``stf_qm_cnt`` 83,726, INFO rings 41,532, NEXT memory 28,971, glue 22,704).
  Budgets 60,000 and 150,000: not met. The walk adds two tags a queue (3,200 flops
  default) and wider node words; not yet synthesized.

Free-cell manager (stf_fcm)
---------------------------

* ``o_pa_head``/``o_pa_next`` per pipe are registered. ``i_pa_pop[p]`` in cycle c: in c+1
  the head is the old next and the next is a new allocation (valid unless no allowed bank
  has a free cell). The banks held by the two pipes' entries are disjoint at all times.
* Free ports: 0/1 from stf_rd, 2/3 from stf_ing with stf_mcr taking port 2/3 in a cycle
  stf_ing does not use it. ``o_*_free_ready`` is combinational from registered state and
  from the banks of the frees presented on the other ports; a refused free is held by its
  source.
* ``o_init_done`` rises when every bank's free list is built.
* Ownership bitmap: one ``stf_ram_tp`` per bank, a bit a row in 32-bit words
  (NC / NB / 32 words: 64 default, 32 reduced; on a register-file macro from 32 words,
  though under the wrappers' flop line), one read-modify-write a cycle:

  =====  ==================================================================================
  stage  (free handshake in c)
  =====  ==================================================================================
  c      handshake; at most one free a bank is ready
  c + 1  S1: a cell the unit holds (pre-allocation FIFO, popped in c, a bank's candidate or
         its claim in M) is refused; any other free reads its word
  c + 2  M: word merged with the two writes it has not seen (W, W2), bit checked: clear is
         a double free, set is cleared (write in c + 3)
  c + 3  ``o_evt.dbl_free`` / ``ptr``; the accepted cell pushed into its cache
  c + 4  ``o_evt.free_cells`` counts it
  =====  ==================================================================================

  A claim moves the cache head to a bank's candidates (4) through the same slot: a set
  bit is a double allocation (dropped, counted, logged), a clear one is set. The lost
  cell is counted at the claim's M, its event the cycle after.
* Rate: each bank's bitmap does one operation a cycle, so a bank takes one free a cycle
  (the first presenting slot of a rotation, a pending return first) and one claim per
  cell it gives. Two allocations and four frees a cycle fit when they hit six banks (NB
  = 8 by default; the reduced build's 4 banks take 4 operations a cycle). Frees of a bank
  wait while its candidates are low (3 or fewer of 4 next cycle) or a claim lost its slot
  in the last cycle, so a bank allocated every cycle keeps a candidate and its frees wait
  (up to 137 cycles in the unit test's one-bank storm, ``unit stf_fcm``). A return of a
  pre-allocated cell goes ahead of the bank's claims. Steering counts such a bank 4 free
  cells lower (banks without queued reads still first), so a pipe moves off it and its
  candidates refill.
* Audit: each bank sweeps its words in idle bitmap cycles; the popcount, with the changes
  made at M on words already counted, is compared with the bank's count of set bits; a
  mismatch is counted once. Words are cleared one a cycle after reset, inside the build;
  claims and the sweep start after the clear.

Multicast (stf_mcr)
-------------------

* ``o_job_room`` (registered): room for one job from each pipe in the job FIFO and the
  packet table. stf_ing checks it at EOP.
* Copy enqueues (``o_cpy_valid``, ``i_cpy_ready``) carry a copy node id
  ``NUM_CELLS + k`` and the packet's ``info_t`` with ``mc`` set and ``pkt`` = table index.
* Copy checks: S2 asks stf_adm (``o_chk``, from flops); stf_adm answers from flops 3
  cycles later and the answer is registered at the input, so S3 is S2 + ``MC_CHK_WAIT``
  (4), the pair waiting in ``MC_CHK_WAIT`` − 1 stages of flops.
* Hand-off: S3 pushes a pair with a passing copy into a ``stf_fifo`` of ``MC_OUT_DEPTH``
  = 16 pairs; the head's copies go to stf_qm and the pair retires when both are taken, so
  a queue sees jobs in order. S0 stalls while 16 pairs are in S1 … S3 and the FIFO
  (credits), so stf_qm's ready moves the tests only once 10 pairs wait.

  =============================  ==========================================================
  figure                         value
  =============================  ==========================================================
  refusal                        stf_qm refuses both lanes together (``o_cpy_ready`` =
                                 not ``o_near_full``), so each cycle it takes copies
                                 retires the head
  FIFO level                     at most 1 + cycles refused since the FIFO was last empty
                                 (``a_handoff_stall_refused``: a stall needs 9)
  seen at the ports              ``o_near_full`` lowers both pipes' ``tready`` the cycle
                                 after (``a_cpy_refusal_tready`` in stf_top)
  depth                          stf_qm bounds each ring (copy ring 8, unicast 15) but
                                 not how long or how often ``o_near_full`` is high (bank
                                 conflicts with reads), so no depth rules the stall out;
                                 ``qm_rate`` has it high in at most 2 % of the cycles
  cost                           16 pairs of about 90 bits in flops, a 16:1 head mux:
                                 7,130 / 7,896 cells (reduced / default) of 35,789 /
                                 41,660, worst slack +666.9 / +556.7 ps at WC (``make
                                 synth-unit UNIT=stf_mcr BUILD=reduced``, ``…=default``)
  =============================  ==========================================================

* Refcount = copies that pass + 1; the extra reference is dropped at the job's last pair
  in S3. A packet whose count reaches zero releases its whole charge at once: ``REL_MC``
  with its cells, ``src`` and ``tc``, on a fixed lane of ``o_rel`` per source, so no
  arbitration moves it: lane 0 replication, lane 1 + p completions from stf_rd p, or a
  cut copy's completion (stf_qm) in a cycle stf_rd p leaves the lane idle. When a
  completion and the end of replication meet on one packet, the completion's lane takes
  it. Completions read the packet's release from a release table (one 1R1W
  ``stf_ram_tp`` copy per completion lane, both written at job start) in the cycle of
  their refcount read.
* ``stf_mcr_rc`` counts. The packet in replication: ``rep_cnt_r`` (passes + 1 −
  completions), which lane 0 and every completion of that packet update; no table is
  read or written for it. At the merge stage of its last pair the count either is zero
  (release on the last lane on the packet) or is handed to the tables. An ended packet's
  count is R − K1 − K2 modulo 2^``MC_RC_W`` (R ≤ 15, so exact): R is written by the hand-off
  only, K1 and K2 by completion lane 1 and 2 only, so each table is a 1R1W ``stf_ram_tp``
  with one writer, copied once per reader (R three times: both completion lanes and the
  hand-off's own row write; K1, K2 twice). Rows hold 16 counts of 4 bits (reduced,
  mixed_b: 64 × 64) or 8 of 5 (default, mixed_a: 128 × 40), one ``fakeregfile`` each
  (``FLOP_MAX_BITS`` 0). A writer writes whole rows from its own copy.

  =====================  ==========================================================
  case                   what happens
  =====================  ==========================================================
  completion, ended      read R, K1, K2 rows (read stage); merge: done = K1 + K2 +
  packet                 this cycle's completions of the packet; zero when done =
                         R; the lane writes K + 1, or, on the packet's last lane at
                         zero, −(the other lane's K), so K1 + K2 = 0 again
  both completions, one  both add both; lane 1 writes K1 + 1, lane 2 writes
  packet                 −(K1 + 1) and takes the zero
  read of a row written  the writer's last write (row, data) is kept one cycle and
  in that cycle          replaces the row read (the read missed it)
  completion meets the   merged into ``rep_cnt_r`` with the last pair's delta; the
  last pair              completion's lane takes a zero
  after reset            the K tables are cleared one row a cycle (64 or 128 cycles,
                         before the free lists are built); ``o_job_room`` stays low
  =====================  ==========================================================

* No copy-node map: C[q] of a completion comes from the ``REL_COPY`` stf_rd sends in the
  same cycle (its queue), or from the queue a cut copy's completion names, registered
  twice so it applies when the node returns.

  ======  ===============================================  ==============================
  cycle   completion, lane 1 + p (c: ``i_done_valid[p]``,   replication end, lane 0 (c: S3
          the copy's ``REL_COPY`` at stf_adm)               of the job's last pair)
  ======  ===============================================  ==============================
  c       completion registered                            refcount update (replication
                                                           register)
  c + 1   refcount read; release table read                merge, zero; RECLAIM += cells
  c + 2   merge, zero; table data                          ``REL_MC`` at stf_adm
  c + 3   padding
  c + 4   release staged, RECLAIM += cells
  c + 5   ``REL_MC`` at stf_adm (``MC_REL_LAG``)
  ======  ===============================================  ==============================

* No-copy packet (every copy suppressed or refused), with an empty job FIFO and no stall,
  counted from its last ingress beat accepted at cycle 0: job at stf_mcr 6, job start 7,
  first pair in S0 8, last pair in S0 7 + k (k = ⌈n/2⌉ pairs for n bitmap ports), its S3
  13 + k, ``REL_MC`` at stf_adm 15 + k, applied 16 + k, counted by the counters from
  17 + k. A SOP decision samples at t + 2 for a first beat at t, so it sees the release
  when 17 + k ≤ t + 2: ``MC_NOCOPY_LAG = 15 + ⌈n/2⌉`` (16 for two ports, 23 for
  sixteen). Stalls (hand-off FIFO
  full, copy nodes) and jobs ahead in the FIFO make it later.
* Free packet entries for the copy tests (``free_pkts_r``): − 1 at a job start, + the
  packets released (``o_rel_valid``, up to 3) 3 cycles later, so a test at R + 4 sees a
  release at R whatever the walker's wait. The table's pools and ``MC_FULL``'s credit
  take the entry back at the walk start (R + 3 at the earliest), so the count leads the
  table by the packets waiting for a walk (``a_pkts_free_ahead``). A walk waits a cycle
  whenever a job start must write the bank it reads (the other bank's pool empty), which
  in the 64-byte storm of ``mc_node_limit`` is most of the time.
* The released packet then goes to the reclaim walker, which only frees cells (free ports
  2/3) and moves no accounting. A cell is freed once its link has returned (stf_buf may
  read a link some cycles after accepting the request: ``a_rsp_free_empty``). A walk stopped by an uncorrectable link word reports the
  unread rest on ``o_leak_valid``/``o_leak_cells`` (to LEAKED) the cycle after it is seen.
* ``o_reclaim_cells`` (RECLAIM, a register): + a packet's cells in the cycle its
  ``REL_MC`` reaches stf_adm, − 1 per walker free accepted by stf_fcm, − a leak report's
  cells. stf_adm's RECLAIM term then follows the release by as many cycles as its
  SHARED_USED. ``o_held_cells``: cells of every job taken and not yet freed or leaked, so
  RECLAIM ≤ ``o_held_cells``.

Congestion (stf_cng)
--------------------

``stf_cng`` holds ``stf_cng_wred`` (WRED and ECN) and ORs the register-window answers of
its parts; each part answers only its own addresses.

==========  =================================================================
point k     ``i_valid[k]``, ``i_queue[k]``, ``i_depth[k]`` from stf_adm
==========  =================================================================
0, 1        SOP cycle 2 of pipe k: a unicast request past the sideband check;
            U[q] of that cycle (the sample of the DT_LIMIT test)
2, 3        copy check of lane k − 2, the cycle after ``i_cpy_valid``
            (stf_mcr S2); U[q] of the ``i_cpy_valid`` cycle, saturated to
            ``cnt_t``
==========  =================================================================

* ``o_mark[k]``/``o_drop[k]`` are registered: the cycle after the evaluation, never both.
  They are the profile's verdict only; stf_adm applies the frame rules: SOP cycle 3
  registers them (a lossless frame's drop becomes a mark; multicast SOP ignores them),
  cycle 4 puts ``WRED`` after codes 1 … 5. A copy's ``o_cpy.ok`` is its U test and no
  drop; ``o_cpy.wred`` is its U test and a drop; ``o_cpy.ecn`` the mark.
* stf_mcr S3 reports ``mcr_evt_t.wred[l]`` with ``cpy_drop[l]`` for a copy refused by
  WRED (``CPY_WRED`` in stf_csr).
* Verdict path per point: the queue's 3-bit profile index (NQ:1, beside stf_adm's depth
  mux), the 8:1 profile select, the LFSR shifted right by ``SLOPE``, then
  ``U + ~MIN + ~(R >> SLOPE) + 1 ≥ 0`` (``MIN + (R >> SLOPE) < U``, equal to
  ``R < (U − MIN) << SLOPE``) as one carry-save level and one carry chain, beside
  ``U ≥ MIN`` and ``U ≥ MAX``, and the verdict flop. No stage is added: the verdict is
  registered in the evaluation cycle as before, so no lag at the ports changes.
  ``make synth-unit UNIT=stf_cng BUILD=reduced``; its cells against the budget: Layout,
  Synthesis.
* State: 8 profiles of 2 × ``CNT_W`` + 6 flops, ``NUM_QUEUES`` × 3 index flops (480 in the
  default build), 4 × 16 LFSR flops. An LFSR advances at the edge ending its evaluation
  cycle; a seed write (``csr_req_t.wr``) at the same edge wins. A profile or index write
  at the end of cycle w is used by evaluations from w + 1.
* Register window: ``stf_cng`` registers the request on arrival and gives the copy to
  both parts, which decode its ``addr``, answer ``hit`` and ``rdata`` in its ``setup``
  cycle and write at its ``wr``; ``stf_cng`` registers their ORed answer (CSR window
  protocol, Configuration and events).

Configuration and events (stf_csr)
----------------------------------

``cfg_t`` is registered in stf_csr and fans out to every unit. Event records
(``stf_pkg``, "Statistics event records") are pulses sampled by stf_csr every cycle and
counted in ``stf_csr_stats``.

* APB: decode and read data registered in the setup phase; no wait states, except the
  unit windows (below), statistics reads (0x3000 … 0x33FF, 0x6000 … 0xFFFF) and counter
  writes: the setup phase registers the access in stf_csr_stats, which takes a slot of
  the counter's lanes at the first cycle they are ready and ends 3 cycles later
  (``PREADY`` in the 5th access cycle at the earliest).
  ``LOSSLESS_TC`` and ``TC_QMAP`` writes take one wait state: their rule is taken in the
  first access cycle a from the write data, ``LL_USED``/``HR_USED`` and the SOP requests
  (``adm_req``) of cycles a − 5 … a whose TC is lossless (a shift of one bit a cycle), and
  the write is done at the end of a. stf_adm takes both registers in a request's first
  cycle, and its first cell is in ``LL_USED``/``HR_USED`` from request + 6 (decision at
  + 4, charge the same cycle, counters registered twice), so no lossless SOP is between
  the old and the new mapping unseen.
* CSR window protocol (``csr_req_t``, ``csr_rsp_t``) to ``stf_cng`` and ``stf_sch``: every
  port of it from a flop. With the APB setup phase in s:

  ======  ==========================================================================
  cycle   what happens
  ======  ==========================================================================
  s       stf_csr registers the request (address, data, strobes, kind; ``setup`` and,
          for a write, ``wr`` for one cycle); its own decode marks a window address
  s + 1   the request on ``o_ureq``; each unit registers it
  s + 2   the unit's parts decode the copy, answer, and apply a write at its end;
          the unit registers the answer. A write's ``PREADY``
  s + 3   the answers at stf_csr (``CSR_RSP_LAT`` = 2 after ``setup``), ORed and
          registered into ``PRDATA``
  s + 4   a read's ``PREADY``
  ======  ==========================================================================

  Every window lies in addresses that never set ``PSLVERR``, so stf_csr decides
  ``PSLVERR`` from its own decode and a unit has no refusal; a unit answers ``hit`` only
  for its own registers (``a_unit_one_hit``, ``a_unit_hit_window``). stf_csr_stats takes
  the APB request in the setup phase as before (it is inside the stf_csr glue).
* ``o_init_done`` = free lists built and counter RAMs cleared (a row a cycle, 128 cycles
  in the default build).

Statistics (stf_csr_stats)
~~~~~~~~~~~~~~~~~~~~~~~~~~

======================  ===========================  ======================================
record                  source, cycle                events a cycle at peak
======================  ===========================  ======================================
``stat_fate_t`` × 2     stf_ing stage 6, last beat    1 per pipe (a frame of one beat)
                        (``o_evt``, registered)
``stat_copy_t`` × 2     stf_mcr S3 (answer of the     1 per copy lane
                        queue check)
``stat_tx_t`` × 2       stf_rd, cycle after the       1 per pipe, either a transmit or a
``stat_drain_t`` × 2    last egress beat / drained    drain: both go with the pipe's one
                        release leaving               release a cycle
XOFF, pause state       stf_adm, ``i_pfc_pause``      up to 256 rises; pending counts,
                                                      swept one port and TC a cycle
======================  ===========================  ======================================

Peak: 2 fates + 2 copies + 2 egress events every cycle, each touching a queue row and
(fates, egress) a port row. Counters that one event lane updates at most once a cycle sit
in that lane's counter RAM (one read-modify-write a cycle); counters that several lanes
update in one cycle pend in narrow accumulators swept into a 64-bit RAM. No RAM is kept
twice: a register access takes a slot of the lanes it needs.

=========  ==========================  =======================  ===========  =============
RAM        lane                        rows (default)           word         read sums
=========  ==========================  =======================  ===========  =============
FQ × 2     fate, pipe p                unicast queues (128)     5 × 64       Q: FQ0 + FQ1 +
EQ × 2     egress, pipe p (a queue's   the pipe's queues (80)   4 × 64       EQ(pipe of q),
           events come from its pipe)                                        or CQ + EQ;
CQ         swept: both copy lanes      multicast queues (32)    5 × 64       P, error, PFC:
SW         swept: port counters        6 × NPORT + 32 (128)     64           one lane
           (row k × NPORT + i),
           error counters
           (row 6 × NPORT + c)
PFC        swept: rises per port, TC   NPORT × 8 (128)          2 × 64
=========  ==========================  =======================  ===========  =============

FQ/CQ fields: enqueued frames, bytes, ECN frames, dropped frames, bytes; EQ: transmitted
frames, bytes, drained frames, bytes. A fate is enqueued or dropped, an egress event a
transmit or a drain, so the dropped (drained) fields are alternates of the first two and
share their adders (3 adders for FQ, 2 for EQ). All RAMs map to macros in both builds.

Event lanes (``stf_csr_ctr``, FQ and EQ): an event on a stf_csr_stats input in cycle c is
at the lane input in c + 1 (registered):

======  ==============================================================================
cycle   what happens
======  ==============================================================================
S0      slot: a register operation, else the skid's event, else the new event; RAM read
        of its row. An event meeting an operation or a full skid goes into the skid (one
        entry); the skid drains in the first cycle without a new event
S1      read data, or the word written in the cycle before for the same row (the RAM
        returns the old word); each field + its increment (a ≤ 14-bit add into 64 bits),
        or the written value; RAM write; the word registered
======  ==============================================================================

Swept lanes (CQ ``stf_csr_cq``, SW ``stf_csr_sweep``, PFC ``stf_csr_pfc``): each cycle
the slot's row (an operation's, else the sweep pointer's, round-robin) takes its
accumulators into the same two-stage read-modify-write, and they restart at this cycle's
increments. CQ and SW register their events on arrival and form each accumulator's sum
from registers; the slot, the one input of the cycle, only selects the increments alone
for a row it takes (and the sweep's DROP sums are formed per port before its mux). Accumulators per row: CQ copies of both lanes (each copy lane a
read-modify-write of its queue's accumulators, two copies of one queue in a cycle through
one lane); SW a port's received (both
fates), transmitted (its pipe), dropped (both fates and both drains) frames and bytes,
and the error increments of ``stf_csr_errs``; PFC rises of ``o_pfc_xoff`` and of
``i_pfc_pause`` (registered once). Widths hold what one row can take in the longest gap
between its slots, ROWS + ROWS / 4 + 2 cycles (operations are 5 or more cycles apart);
assertions check that no accumulator reaches its maximum.

Register access, setup phase s (APB ``PREADY`` high in t + 4):

======  ==============================================================================
cycle   what happens
======  ==============================================================================
s       address decoded; rows, access kind, write value ({held high word, ``PWDATA``}) and
        a register's or log's value registered (nothing from ``PADDR`` reaches a RAM pin)
t > s   the operation takes the slot of every lane of the counter in one cycle, once all
        are ready (a swept lane always is; an event lane when its skid is empty): a read
        adds 0 (event lanes) or the row's accumulators (swept lanes); a write forces the
        field to the value (FQ/CQ lane of pipe 0, or EQ for ``Q_TX_*``) or to 0 (the
        other lanes that keep the field)
t + 1   lanes' S1
t + 2   the lanes' words registered; field select into three 64-bit operands, registered
t + 3   three-operand sum (one carry-save level, one carry-propagate add); low word out,
        high word latched (a low-word read), or the latch out (a high-word read)
======  ==============================================================================

The 64-bit value of a counter is one snapshot of all its lanes: every lane takes the slot
in cycle t, and each lane's word holds the events that were on the stf_csr_stats inputs
up to t − 2. Registers, logs, watermarks and PG state are taken at the edge ending s. One
access is in flight (APB), so the control registered in s holds to t + 3. An event lane
can be busy every cycle only at more than line rate (fates, transmits) or during a drain
of a port's queues (drains); copy lanes can be busy for as long as replication is
saturated, which is why the multicast queues are swept. So an event lane's skid that
fills at an operation drains within a few cycles at line rate; a second ``Q_CNT`` access
waits for that.

Watermarks: every entry compares its counter with its watermark each cycle and loads the
counter on a rise or a register write. An update at the rise events instead (a unicast
charge, an accepted copy, a HEADROOM charge: the only events that raise U and HR) needs
per event lane a mux of the counter and one of the watermark over all rows, two muxes a
row for two lanes against one compare; it measured 110,981 cells for stf_csr against
105,384 (``make synth-unit UNIT=stf_csr BUILD=reduced``), so the compare stays. A RAM per
lane would need a second read port for register reads under a charge every cycle.

Files: ``stf_csr_stats`` (event lanes, register decode and access path, watermarks),
``stf_csr_ctr`` (one lane's RAM and read-modify-write), ``stf_csr_cq``, ``stf_csr_sweep``,
``stf_csr_pfc`` (swept lanes), ``stf_csr_errs`` (error increments and first-error logs).
``dv/unit/stf_csr_stats`` drives every lane every cycle (hot rows for same-row updates)
and checks each read against an independent count: the value of one cycle between the
setup phase and the data, every event 3 or more cycles before the setup phase in it;
across 2^32 on one byte counter by traffic and after a preload on a port and a queue
counter; counter writes of every kind; and after a reset with counts in the RAMs.

Watermarks: ``HR`` and ``P`` per PG come from ``stf_adm`` (``o_pg_hr``, ``o_pg_p``,
registers), U from ``o_qdepth``; each watermark flop takes the max every cycle, and a
register write in its access phase loads the current value.
``stat_drain_t`` counts ``DROP[reason]`` (``DRAIN_WATCHDOG`` or ``DRAIN_DISABLED``) and
``DROP_FRAMES[src]``; ``wd_evt_t`` sets ``IRQ_STATUS`` bits 8 (entry) and 9 (exit) a cycle
after it arrives.

RAMs and macros (stf_ram_sp, stf_ram_tp)
----------------------------------------

Under ``SYNTHESIS`` the wrappers map an array of more than 4,096 bits (``stf_ram_tp``:
``FLOP_MAX_BITS``, default 4,096) onto ASAP7 macros; smaller arrays stay flops.
``stf_ram_sp`` tiles one one-port type (``fakeram7_*``, ``fakeram_*``; ``stf_ram_macro``
holds one macro), ``stf_ram_tp`` one 1R1W ``fakeregfile_*`` type (``stf_ram_rf``, write
mask tied on), in depth and width. Rule: the type with the fewest tiles, since the macro
count of a layout block drives its placement and routing (at most 16 a block is the
layout target), among the types whose placement cost is within 2× that of the cheapest
tiling (``COST_SLACK_PCT``); then the least placement cost. Placement cost: the LEF
outline grown by the 2 µm halo, plus 1,000 µm² a macro (power ring, pin escape), plus
the read mux of a depth tiling. A depth tiling registers the tile of the last read, one-hot, and
ANDs-ORs the tiles' outputs (``make synth-unit``: a 4-deep 1024-bit stf_buf bank,
reduced, 9.9 k cells on a binary select, 3.6 k on the AND-OR; stf_lnk default, 2-deep
NEXT and INFO, 17,239 cells before and 16,270 after, the stf_lnk sources otherwise as
before its split); the macro's access (218–227 ps) leaves the read in the same cycle, so the read
latency stays one cycle. The macros are Liberty black boxes (stubs in ``syn/macros``).
The synthesis view relies on the macro's output holding its last read while the macro is
not enabled, as a compiled SRAM does; the platform's one-port models drive X there.

Macros per array (from a Yosys elaboration of ``stf_top`` with ``SYNTHESIS``, macro cells
counted by instance; the totals per build and by type are ``make synth``'s report, not
kept here):

====================================  ===========  ====  ==================  ========  ========
array                                 rows × bits  inst  macro (default)     default   reduced
====================================  ===========  ====  ==================  ========  ========
``stf_buf`` data bank slice           2048 × 512   16    fakeram7_2048x39    1 × 14    4 × 4 ¹
``stf_fcm_bank`` free list            2048 × 16    8     fakeram7_2048x39    1         1
``stf_fcm_own`` ownership bitmap ⁵     64 × 32      8     fakeregfile_64x64   1         1
``stf_lnk`` link                      2048 × 20    8     fakeram7_2048x39    1         1
``stf_lnk`` NEXT                      2560 × 21    8     fakeram7_2048x39    2 × 1     1
``stf_lnk`` INFO                      2560 × 62    8     fakeram7_2048x39    2 × 2     1 × 2
``stf_mcr`` packet table              512 × 21     2     fakeram7_2048x39    1         1
``stf_mcr_rc`` release table ⁴        1024 × 14    2     fakeregfile_128x64  8         8
``stf_mcr_rc`` count tables           128 × 40     7     fakeregfile_128x64  1         1 ⁶
``stf_mcr_pool`` packet pools         128 × 36     2     fakeram7_128x64     1         1
``stf_mcr_pool`` node pool            1024 × 48    1     fakeram7_2048x39    1 × 2     1 ²
``stf_mcr_pool`` zero pool            256 × 40     1     fakeram_256x64      1         1
``stf_ing`` rollback ring             128 × 14     2     fakeregfile_128x64  1         1
``stf_rd`` ROB data                   16 × 1024    2     fakeregfile_64x64   1 × 16    1 × 16
``stf_csr_ctr`` queue counters ×2     128 × 320    2     fakeregfile_128x64  1 × 5     1 × 5 ³
``stf_csr_ctr`` pipe queues ×2        80 × 256     2     fakeregfile_128x64  1 × 4     1 × 4 ³
``stf_csr_ctr`` copy queues ×2        32 × 320     2     fakeregfile_64x64   1 × 5     1 × 5
``stf_csr_ctr`` PFC counters ×2       16 × 1024    1     fakeregfile_64x64   1 × 16    1 × 16
====================================  ===========  ====  ==================  ========  ========

Depth × width tiles each; ×2: main and mirror copy. Reduced build (4,096 cells): ¹ one
slice a bank, 1024 × 1024 on fakeram7_256x256 (1 × 27 fakeram7_2048x39 would be more
tiles; default: two slices a bank, so that a layout block holds 16 macros); free lists
and link 1024 rows, NEXT 640 × 19 and INFO 640 × 59 on fakeram7_2048x39; node maps
256 × 4 in flops; ² node pool 256 × 40 on fakeram_256x64; ³ 32 and 24 rows on
fakeregfile_64x64; ring 128 × 12. ⁴ The 1R1W release table of the refcount rework, by
the tiling rule (8 fakeregfile_128x64 tiles for 1024 × 14), not counted by an elaboration;
the totals add it in place of the four 512 × 14 one-port tables counted before it.
⁶ Reduced: 64 × 64 on fakeregfile_64x64. ⁵ Reduced: 32 × 32 in 4 banks on fakeregfile_32x46; under the 4,096-bit flop line, put on
a macro by ``stf_fcm_own`` (``FLOP_MAX_BITS`` 0 from 32 words): 1.7 k cells a bank
(reduced) against 7.6 k in flops.

Macros per unit and their LEF outline area, before the fewest-tiles rule (least
placement cost, ``fakeram7_*`` and ``fakeregfile_128x64`` only) and after, same
elaboration count:

=========  ======================  ======================  =====================  =====================
unit       default before          default after           reduced before         reduced after
=========  ======================  ======================  =====================  =====================
stf_buf    256, 715,008 µm²        216, 731,587 µm²        64, 178,752 µm²        64, 178,752 µm²
stf_lnk    56, 189,671 µm²         56, 189,671 µm²         68, 36,421 µm²         28, 94,835 µm²
stf_mcr    26, 39,528 µm²          19, 55,616 µm²          18, 6,380 µm²          10, 22,449 µm²
stf_fcm    8, 27,096 µm²           8, 27,096 µm²           4, 13,548 µm²          4, 13,548 µm²
stf_csr    88, 24,719 µm²          88, 22,284 µm²          88, 24,719 µm²         88, 20,599 µm²
stf_rd     0 (flops)               16 a pipe, 3,746 µm²    0 (flops)              16 a pipe, 3,746 µm²
stf_ing    0 (flops)               1 a pipe, 281 µm²       0 (flops)              1 a pipe, 281 µm²
total      434, 996,021 µm²        421, 1,034,307 µm²      242, 259,820 µm²       228, 338,235 µm²
=========  ======================  ======================  =====================  =====================

The price is macro area where a shallow array goes onto a deep macro: the reduced
``stf_lnk`` NEXT (640 rows) and INFO take one and two fakeram7_2048x39 for three and five
smaller tiles, 2.6× the unit's macro outline.

Over the 16 a block: ``stf_buf`` and ``stf_lnk`` are laid out as several blocks ("Layout
blocks" under "Bank schedule"); ``stf_csr`` (eight counter RAMs of up to 16 tiles) needs
its arrays merged or the unit laid out as several blocks.
