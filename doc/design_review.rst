Design review findings
======================

Faults found when the plan was reviewed before design, each with its failing case, its
severity, the fix taken into the architecture, and the test or run that covers it. A row
whose covering test does not exist yet says so; the known-issues list carries it. Rows
from 46 on were found by tests of the built design.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Watchdog storm on a lossless queue of 400 cells behind a 32-cell MAC FIFO: drain
       reads needing credits stop after 32 cells, the storm never ends and the port's
       other queues stall; a disabled port's multicast copies never complete.
     - serious
     - Drain reads take no credit and no ROB slot; data dropped at the bank, cells freed
       on return.
     - ``port_disable_mc`` (queued frames and copies of a disabled port drained, cells
       freed); ``disable_zero_credit``; the storm case with credits held at zero:
       ``wd_bringup``, and ``watchdog_zero_credit`` against the model.
   * - 2
     - 4,096-cell build: a fully reserved headroom pool (6,176 cells) exceeds the
       buffer, SHFREE < 0 from reset and every lossy frame past QMIN drops.
     - serious
     - Reset defaults derived from the parameters (interface specification, "Reset
       defaults"); the small builds oversubscribe the pool and say so.
     - ``smoke`` in every build; ``unicast_all`` on the reduced build. Incast from reset
       defaults: not yet.
   * - 3
     - Pipe 1 takes one frame and idles holding two banks; in the 4-bank build pipe 0
       reaches half the buffer while admission counts it free; lossless frames end as
       ``NO_CELL``.
     - serious
     - An idle pipe returns its pre-allocated cells; steering balances free counts;
       SKID covers the rest.
     - ``tb_stf_fcm`` (hold low returns the cells, refill within 4 cycles);
       ``fill_one_pipe`` (reduced build: pipe 1 idle, pipe 0 fills the buffer, no
       ``NO_CELL``, drops as the model predicts).
   * - 4
     - A peer pauses a lossy TC forever during a 64-byte multicast flood: that port's
       copies take all 1,024 packet entries; multicast elsewhere drops ``MC_FULL``.
     - serious
     - Dynamic thresholds per multicast queue on copy nodes and packet entries as well
       as cells.
     - ``mc_paused_queue`` (a port paused on every TC: its multicast queues refuse copies
       at their thresholds, ``CPY_DROP`` equal to the model's; the other ports' copies
       all arrive).
   * - 5
     - Double-bit error in NEXT cuts a lossless queue during 15-to-1 incast: the lost
       frames' P and HR are never released, XOFF sticks on 15 ports.
     - serious
     - Per-queue cell sums and, per lossless queue, per-ingress-port sums; a cut
       releases exactly. The per-port sums gave way to the cut walk of row 80.
     - ``cut_lossless_incast`` (NEXT and INFO double-bit error in a paused lossless queue
       under a six-source incast with headroom in use: no PG left in XOFF, HR_USED 0,
       the port's other lossless queue intact); ``ecc_inject`` covers single-bit errors
       in every memory and a double-bit link error.
   * - 6
     - TC-to-queue map changed while TC 3 is paused: frames queued under the old map
       leave during the pause.
     - serious
     - The pause mask uses the TC in the cached head INFO.
     - ``map_change_pause``.
   * - 7
     - Block reset while an upstream pipe is mid-frame: the frame's tail is taken as a
       new frame.
     - minor
     - Integration rule (upstream restarts at a frame boundary) and a per-pipe ingress
       enable.
     - ``reset_mid_traffic``.
   * - 8
     - Multicast M (EOP t, ports 1-8) and unicast U (EOP t+1, port 8, same TC): U's
       fixed-latency enqueue lands before M's seventh copy, reversing arrival order.
     - serious
     - Copies go to dedicated multicast queues per port; replication keeps job order.
     - ``mc_uc_order``.
   * - 9
     - Queue {A}; enqueue B, dequeue A next cycle: NEXT[A] forwarded but INFO[B] read
       from RAM before its posted write lands; B leaves with a stale length.
     - serious
     - Posted NEXT and INFO writes are both forwarded to reads.
     - ``tb_stf_qm`` (1→2→1 and same-cycle cases under bank conflicts); ``qm_one_bank``
       (every node in one bank, each posted write checked at the RAM port).
   * - 10
     - 15-to-1 incast with lossy DT drops: SHFREE from physical free cells depends on
       read timing, so admission cannot be replayed by a model.
     - serious
     - SHFREE from accounted cells with fixed lags; releases at the last egress beat.
     - ``incast_lossless`` (lossy ``DT_LIMIT`` drops on the incast port equal the
       model's).
   * - 11
     - 72-cell multicast to 15 queues with QMIN 72: the reserve term falls by 1,080 for
       72 cells; releases at dequeue free accounting 1,250 cycles before the cells.
     - serious
     - Reserve and bucket rule from MIN occupancy (Umin); release only after the cells
       are read or freed; SKID formula.
     - Not yet: multicast with a slow port plus lossless under XOFF at full buffer.
   * - 12
     - 129-byte frames at line rate: two dependent 8-cycle read loops per frame plus
       waits exceed the 20.3 cycles a frame takes on the wire.
     - serious
     - Read loop 6 cycles; the next frame's head read may issue while the previous
       frame's last read is in flight.
     - ``unicast_129`` (all 16 ports at line rate, throughput printed).
   * - 13
     - Reads from five ports granted to a bank being written for 2-3 cycles overflow its
       4-deep read queue.
     - serious
     - A grant needs room in the target bank's queue.
     - Read-queue overflow assertion ``a_rq_no_overflow`` in ``stf_buf``, active in every
       simulation; a stress with both pipes writing one bank: not yet.
   * - 14
     - 15-to-1 incast at 129 B: XON fires while HR is still full; the next episode adds
       ~157 more; peak HR 268 > 193.
     - serious
     - Releases take HEADROOM first; XON needs HR = 0.
     - ``incast_lossless`` (peak headroom printed against 193 per port and class);
       ``xoff_toggle``. A 129-byte incast over many episodes: not yet.
   * - 15
     - Full-rate multicast: a one-chain reclaim walker frees 0.2 cells a cycle against
       0.79 needed; the backlog eats the shared pool.
     - serious
     - 16-context walker, up to 2 cells a cycle.
     - ``mc_full_rate`` (two-copy multicast at 64 and 129 B, full rate): no drop, every
       copy delivered, ``RECLAIM`` peak within its allowance (seed 1 listed; 2 and 3
       also run and pass).
   * - 16
     - Pause arrives while the pipe is loaded: calendar, bank and ROB waits push the first
       beat of a just-dequeued paused frame past the stated bound.
     - serious
     - Bound stated at dequeue (3 cycles) plus the derived worst-case read path.
     - Pause-bound checker in every test; ``pause_tc``, ``xoff_toggle``.
   * - 17
     - A jumbo admitted behind four one-cell frames not yet visible in SHFREE takes 160
       cells against a skid of 148.
     - minor
     - SKID = 2 × (72 + A + lag) + 4 + ring cells.
     - Not yet: admission at full buffer without ``NO_CELL``.
   * - 18
     - Bad jumbo frames back to back on both pipes: ring peak 78, and a refused free
       grows it with nothing throttling ingress.
     - minor
     - Ring of 128 entries; ring level in the ``tready`` conditions.
     - ``bad_jumbo_b2b`` (default and mixed_a builds); ``a_ring_overflow`` in ``stf_ing``.
   * - 19
     - Other ports of the pipe busy: calendar and ROB waits push latency past 40.
     - minor
     - Budget includes the waits (33 loaded); figure reported idle and loaded.
     - ``latency`` (idle figure).
   * - 20
     - SHFREE's 128-input reserve sum does not fit one 2.35 ns cycle.
     - minor
     - Running counters.
     - ``make synth BUILD=reduced``: no SHFREE or MIN_RSV register among the failing
       endpoints; the release sum before it (``shared_rel_r``) failed by 540 ps, and meets
       the clock with 704 ps to spare in ``stf_adm`` alone after its rework (known
       issues). Default build not yet timed as a whole.
   * - 21
     - The audit during traffic counts dequeued-but-unread cells as leaked.
     - minor
     - Every holder keeps a running count; the audit compares against their sum.
     - ``AUDIT_ERR`` read as 0 at the end of every top-level test; ``tb_stf_fcm``
       (a holder count kept off by 1, then by 3, under traffic: one audit event each).

Second review of the plan
-------------------------

Cases worked through the plan and the requirements after the first integration. Each held
for the plan; the fix is in the interface specification and the design.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 22
     - Upstream carries whole frames, so a jumbo arrives complete. Its first cell sets
       XOFF and, with the bucket chosen per cell, its other 71 cells go to HEADROOM;
       850 cycles of 129-byte frames add 84 and the jumbo the peer finishes adds 72:
       227 > 193, a lossless drop with an obedient peer.
     - serious
     - A lossless frame's bucket is fixed at its SOP decision: the frame in progress
       when XOFF rises stays in LOSSLESS. A pool used past its size (LOSSLESS or
       HEADROOM) is taken out of SHFREE.
     - ``hr_two_jumbo`` (store-and-forward peer; peak HR printed against 193: 156).
       With the per-cell bucket applied to a copy of the design, it fails with HR_USED
       226. The SOP decision's XOFF sample (``t − 4``): ``xoff_sop_lag``.
   * - 23
     - Shared pool exhausted; fifty paused, empty lossy queues each take a jumbo admitted
       by the MIN test: 8 cells to MIN and 64 to SHARED each, 3,200 SHARED cells that do
       not exist, taken from the lossless pools' physical cells.
     - serious
     - A frame admitted by its MIN alone stops at its first SHARED cell and is dropped at
       EOP with ``DT_LIMIT`` (rolled back).
     - ``min_only_jumbo``.
   * - 24
     - SHFREE subtracts the unused MIN reserve but not the MIN cells in use: filling 96
       MINs raises SHFREE by 768 while 768 more cells are held; lossy traffic ends about
       450 cells inside the lossless pools.
     - serious
     - SHFREE subtracts MIN_RSV = Σ max(QMIN, Umin), which a cell moving from unused to
       used MIN leaves unchanged.
     - ``min_rsv_fill``; assertion ``a_min_rsv`` in ``stf_adm_q``.
   * - 25
     - A queue cut by an uncorrectable NEXT word releases U, Umin and SHARED of, say,
       3,500 cells that leak: SHFREE counts them free and lossy queues then fill cells
       reserved for the lossless pools until reset.
     - serious
     - LEAKED counts every cell lost with its accounting released (cut queue, frame
       after a bad link word, unreclaimed multicast rest, discarded free cell) and is
       subtracted from SHFREE from the cycle the loss is found; register ``LEAKED``.
     - ``cut_leak``.
   * - 26
     - A port's MAC stalls mid-jumbo with its credits spent and nothing in flight;
       software disables the port. The frame's last sent beat has already left without
       ``tlast``; the rest drains silently; after re-enable the next frame continues the
       old one at the MAC.
     - serious
     - One credit per port is kept for ending a cut frame: normal reads need two credits
       left, the cut frame's last sent beat takes the kept one.
     - ``disable_zero_credit`` (credits held at zero throughout); assertion
       ``a_grant_kept_credit`` in ``stf_sch``.
   * - 27
     - A multicast packet's SHARED, P and MC_USED fall cell by cell as the reclaim walker
       frees them, at times no port shows; near a threshold the model cannot predict a
       unicast frame's fate.
     - serious
     - The packet's whole charge is released 5 cycles after its last copy's U[q]
       (copy complete at its last egress beat); the walker only frees. RECLAIM (released,
       not yet freed) is covered by RECLAIM_ALLOW in SKID, and SHFREE takes any excess.
     - ``mc_release_dt`` (drops equal the model's; RECLAIM peak within its allowance);
       it failed on the per-cell release, and fails against a model that releases one
       cycle early. Assertions on the release lag in ``stf_mcr`` and ``stf_mcr_rc``;
       ``make formal`` proves the release once per zero, on its lane, at its lag.
   * - 28
     - WRED profile of a lossless queue with WRED enabled and ECN disabled, U above MAX:
       the plan says lossless queues are only marked but gives no verdict for a
       drop-only profile; a TC_QMAP that puts a lossless and a lossy TC in one queue
       makes "lossless queue" undefined.
     - minor
     - Lossless is the frame's TC at its SOP decision; a lossless frame's drop verdict
       becomes a mark (interface specification, "WRED and ECN").
     - ``tb_stf_cng_wred`` (verdicts); top-level: ``wred_profile`` (written separately
       from the specification, not on this branch).
   * - 29
     - An LFSR that advances only when its queue's profile is enabled, or only on frames
       that reach the WRED test: a profile write on one queue, or a DT_LIMIT drop,
       shifts every later verdict at that point, so the model's LFSR runs on events it
       must derive from configuration it cannot time.
     - serious
     - Every evaluation advances once, whatever the profile and the frame's fate:
       every unicast SOP decision past the sideband check, every copy check after the
       copy-node and packet-entry tests; copy lane = parity of the copy's bitmap bit;
       compared value before the advance; a seed write wins over an advance in its
       cycle; seed 0 loads 1.
     - ``tb_stf_cng_wred`` (random seed and profile writes among evaluations on all
       points); assertions ``a_one_advance``, ``a_no_advance``, ``a_seed_load``,
       ``a_lfsr_nonzero`` in ``stf_cng_wred``.
   * - 30
     - R < (U − MIN) << SLOPE after a 160:1 profile mux and the 128:1 depth mux: mux,
       subtract, shift and compare in series do not fit 2.35 ns.
     - minor
     - Evaluated as MIN + (R >> SLOPE) < U, equal for integers: the shift runs beside
       the depth mux, one compare follows.
     - ``tb_stf_cng_wred`` computes the verdict by the literal formula; timing: not yet
       (no synthesis run).
   * - 31
     - A copy that fails its U test and would also be WRED-dropped: counted twice, or
       by the wrong reason; software cannot tell WRED refusals from threshold refusals.
     - minor
     - U test first; a WRED refusal only for a copy that passed it; ``CPY_DROP`` counts
       both, ``CPY_WRED`` the WRED ones; ``mcr_evt_t.wred`` per lane.
     - ``stf_csr`` unit test (``CPY_WRED``); top-level: ``wred_profile`` (not on this
       branch).

   * - 32
     - A dequeue's charge and the wheel's refill reach one bucket in the same cycle: two
       write lanes on one token register; with the charge applied before the cap, a full
       bucket keeps up to K × RATE it should have lost.
     - serious
     - The charge folds into the refill's three-operand sums, refill and cap first, then
       the charge (interface specification, "Shapers"); the lanes never write one
       bucket.
     - ``tb_stf_sch_shp`` (dequeues placed on their bucket's refill cycle with the bucket
       full; a mutant with the order swapped fails it); assertion ``a_lanes_distinct``.
   * - 33
     - Conform bits registered once more than the tokens: the port's next choice, 3 cycles
       after a dequeue, still sees T ≥ 0 and sends a second frame on one conformance
       (T down to −2 frames, a burst of BURST + 2 frames).
     - moderate
     - Conformance read straight from the token flops; the charge lands at the end of
       d + 2, before the port's next choice at d + 3.
     - Assertion ``a_charge_before_next_deq``; ``tb_stf_sch_shp`` compares T and the
       conform bits with its model every cycle.
   * - 34
     - A DWRR queue held back by its shaper stays in the round: each visit adds a quantum,
       the deficit grows without bound and the queue then sends many frames at once,
       far beyond its DWRR share.
     - serious
     - A non-conforming queue is out of the round mask: the pointer passes it and it earns
       nothing; its deficit is kept.
     - ``dwrr_shares`` (shapers unlimited); ``shaper_sp_dwrr`` and ``shaper_port_rate``
       (DWRR shares inside a shaped port).
   * - 35
     - Conformance as T ≥ len: a 9,216-byte frame behind a bucket with BURST 4,096 never
       goes.
     - serious
     - Conform when T ≥ 0; the charge may take T below 0, so long frames leave at the
       shaped rate.
     - ``tb_stf_sch_shp`` (BURST 1,000, 9,216-byte frames, refill credited within 0.1 %
       of 1 Gb/s).
   * - 36
     - A disabled port behind a 10 Mb/s shaper drains 400 cells in about 40 ms, and the
       drain is charged; a paused queue's tokens grow without bound and it bursts for
       as long as it was paused.
     - serious
     - Drain dequeues ignore the shapers and charge nothing; T is capped at BURST.
     - ``tb_stf_sch_shp`` (an idle queue fills exactly to BURST and then sends BURST to
       BURST + a frame); ``shaper_pause_drain`` (pause and disabled-port drain with
       shapers on, default and mixed_b).
   * - 37
     - Both stf_sch instances answer the shared ``SHP_OVERHEAD``; stf_csr's one-hit
       assertion fires. An all-ones "unlimited" reset value makes 0x4000 read non-zero
       where software and ``csr_access`` expect a reserved 0.
     - minor
     - Pipe 0 answers ``SHP_OVERHEAD``, both pipes store it; RATE 0 is unlimited.
     - ``tb_stf_sch_shp`` (one answer per address, owner pipe, reset values);
       ``csr_access``.

PFC watchdog
------------

Cases worked through the plan while the watchdog was designed. Tests named ``watchdog_*``
are written against the reference model from the interface specification; ``wd_bringup``
is the directed test of the design.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 38
     - TC 3 of a port in storm with 400 cells queued, TC 0 of the same port at line rate:
       drained through the port's job context, TC 0 gets no frame until the drain ends.
     - serious
     - A drain context per pipe in ``stf_rd``, fed by a storm picker in ``stf_sch``;
       drain reads only in cycles without a normal grant; the stormed queue leaves the
       port's choice.
     - ``wd_bringup_rate`` (TC 0 at 25.00 Gb/s during a 480-cell drain);
       ``watchdog_storm`` (the port's two lossy TCs at line rate during the drain);
       assertions ``a_wd_grant_free``,
       ``a_storm_not_normal``.
   * - 39
     - The storming peer also stops our MAC: credits held at zero, drain reads that need
       credits never finish and the queue never empties.
     - serious
     - Drain reads take no credit and no ROB slot.
     - ``wd_bringup`` (credits held throughout the drain); ``watchdog_zero_credit``;
       assertion ``a_wd_grant_no_credit``.
   * - 40
     - Arrivals to the stormed queue are admitted and charged: their PGs on 15 sources
       stay in XOFF, and the storm spreads upstream.
     - serious
     - Drop at SOP (``WATCHDOG``, no charge); a drained frame releases U, MIN or SHARED,
       P and HEADROOM first, at its last cell's free.
     - ``wd_bringup`` (XOFF falls after the drain, ``LL_USED`` 0); ``watchdog_incast``;
       assertion ``a_storm_drop`` in ``stf_adm``.
   * - 41
     - A frame admitted at SOP 2 cycles before the storm entry is enqueued after the drain
       found the queue empty; a drain of only the frames present at entry leaves it
       paused, holding XOFF, until RESTORE.
     - serious
     - The drain takes every frame dequeued while in storm; the picker watches the
       queue's ready state every cycle.
     - ``watchdog_storm`` (two feeding ports at line rate across the entry; a frame
       admitted exactly 2 cycles before it is not aimed at).
   * - 42
     - Two lossless queues of one port, paused by one PFC frame, enter storm at the same
       tick: a counter stepped once a cycle counts one entry.
     - minor
     - Entry and exit counts are popcounts (groups of 16, then the sum).
     - ``watchdog_enable_clear`` (TC 3 and TC 4 of one port enter at one tick after
       ``ENABLE`` is set again: ``WD_ENTRIES`` as the model, both exit at one tick).
   * - 43
     - Pause toggling at a period below RESTORE: a restore timer that sums clear time
       ends the storm while the peer still storms.
     - minor
     - Restore counts a continuous run; a cycle of pause restarts it (detection
       likewise).
     - ``watchdog_restore`` (pause toggling every 3 cycles around both thresholds).
   * - 44
     - Port disabled while its queue is in storm: the port's drain (which ignores pause)
       and the storm picker both take the queue; a frame counted and released twice.
     - serious
     - A stormed queue leaves only through the drain context (``DRAIN_WATCHDOG``) until
       its exit; one dequeue per pipe a cycle, the picker only without a normal one.
     - Assertions ``a_storm_not_normal``, ``a_wd_deq_storm``; ``watchdog_port_disable``
       (the port disabled during the storm drain: ``DRAIN_WATCHDOG`` and
       ``DRAIN_DISABLED`` as the model, every cell freed once).
   * - 45
     - Port drain reads tag their return {last, port}, using every tag bit in the default
       build: a watchdog drain return would be taken for a port's.
     - serious
     - ``cell_rd_t.wd``, returned by ``stf_buf`` in ``cell_rsp_t.wd``.
     - ``wd_bringup``; assertions ``a_wd_rsp_in_flight``, ``a_rsp_in_flight``.
   * - 46
     - Every node in one bank, dequeues reading it: reads keep its INFO write queue at the
       near-full level (8 of 16); a burst of both pipes' enqueues and both copy lanes
       raises ``o_near_full``, copies stop a cycle later, and the unicast enqueues still
       in the ingress pipelines (7 cycles) push the queue to 17: an INFO write lost
       (``qm_one_bank`` seed 1 on 16 entries: burst from cycle 15,124, near full 15,127,
       overflow 15,133). Worst case 24.
     - serious
     - Write queues 24 deep, near-full level kept (above 8 entries); copies refused in
       the cycle ``o_near_full`` is high. Worst case 22 (unit contracts, "Node
       memories").
     - ``qm_one_bank`` (seeds 1, 2; peak 22 on seed 2, 20 on seed 1); assertion
       ``a_no_overflow`` in ``stf_qm_wq``.
   * - 47
     - Copy-node map over the flop line (default build) planned as two banks by node low
       bit, with the node pool split so that lane l always takes a bank-l node. Frames of
       bitmap {t, s} from source s: the copy to s is suppressed, t always falls on lane 0
       and takes a bank-0 node; when bank 0 runs out replication stalls with every bank-1
       node free.
     - minor
     - Not built: the pool stays one pool. A map within the flop line (reduced) is one
       plain array with two writes and two reads a cycle; larger ones (default, mixed_a,
       mixed_b) keep the banked map with posted writes.
     - ``multicast_basic`` (default, mixed_b), ``mc_full_rate``, ``port_disable_mc``
       (default, mixed_b) on the banked map; ``smoke`` and ``soak`` (seeds 83, 85) on
       reduced on the plain array.
   * - 48
     - RAM tiling by fewest tiles alone: the reduced ``stf_lnk`` INFO (640 × 59) moves
       from 5 × fakeram7_128x64 to 2 × fakeram7_2048x39 (159,744 bits for 37,760) and
       NEXT (640 × 19) from 3 × fakeram7_256x32 to one (79,872 bits for 12,160): the
       unit's macro outline grows from 36,421 to 94,835 µm², and its 28 macros are still
       over 16 a block.
     - serious (area)
     - Fewer tiles are taken only among types within 2× of the cheapest tiling's
       placement cost (``COST_SLACK_PCT``). At 1.5× the small one-port types won the node
       maps and raised ``stf_mcr`` (default) from 26 to 33 macros, so 2× is kept and the
       stf_lnk area is the accepted price of 68 → 28 macros. The units still over 16 a
       block (stf_buf, stf_lnk, stf_csr) are listed in the unit contracts, "RAMs and
       macros", for merged arrays or split layout blocks.
     - Macro count and outline area per unit from a Yosys elaboration of both builds
       (unit contracts, "RAMs and macros"); ``make synth-unit`` reports of stf_rd and
       stf_ing.
   * - 49
     - ``SYNTH_MEMORY_MAX_BITS`` back to the flow's 4,096: a unit that still infers a
       plain array over 4,096 bits outside the RAM wrappers stops ``make synth``.
     - minor
     - ``make elab`` now fails on an inferred memory over 4,096 bits in the synthesis
       view; none in the default or reduced build (largest: the stf_ing skid FIFO,
       2 × 1,178).
     - ``make elab`` (``syn/elab_check.py``).
   * - 50
     - Shaper RATE/BURST table, two buckets a row (default 44 rows): at the last even
       slot of the buckets (86) the wheel fetches row 44, past the table; at slot 87 it
       becomes the current row, so slots 0 and 1 after the wrap would refill from a
       wrong RATE and BURST.
     - minor
     - None needed: the row index counts wheel slots modulo K (a power of two, at least
       NB) and wraps at K / 2 rows, not at NB / 2; rows past NB / 2 are the idle slots
       and the read port returns the reset (unlimited) row for them, never an undefined
       one; the row for slots 0 and 1 is fetched at slot K − 2 or K − 1.
     - Assertions ``a_rb_cur_fresh``, ``a_rb_nxt_fresh`` (held rows equal the table's,
       every cycle, across the wrap), ``a_rb_fetch_in_time``; ``tb_stf_sch_shp`` seeds
       1, 2 with rates on every bucket and back-to-back register accesses.
   * - 51
     - Per-source write rings drained from the head only, urgent at the near-full level:
       a copy ring pushed every cycle loses a drain whenever a read or another ring's
       head takes its head's bank, and never wins it back; after a few such cycles it
       passes 6 entries and ``o_near_full`` stops copies and unicast with two copies a
       cycle offered (97 % of the copies taken, near full in 3 % of the cycles, where
       per-bank queues took all).
     - serious
     - Each ring drains either of its two oldest entries, up to two a cycle; a ring head
       above ``QM_WQ_URGENT`` = 2 entries goes ahead of a read that was not refused in
       the last cycle (ahead of every read above 6). Urgency alone at 2, without the
       refused-read rule, starved reads (a queue not ready for 400 cycles in
       ``qm_one_bank``).
     - ``unit stf_qm:qm_rate`` (seeds 1, 2: at least 98 % of the copies, near full at
       most 2 % of the cycles; seen 99.7 %, 1–5 of 1,500 cycles); ``qm_one_bank``.
   * - 52
     - Queue cut taking U and Umin from stf_adm "less the frames in flight": a frame
       count subtracted from a cell count, with no stated source for the cells in flight
       and no rule for an enqueue in the cut's cycle.
     - minor
     - Not built: the cut still takes U, Umin and the lossless cells from stf_qm's own
       per-queue counts (unchanged).
     - ``unit stf_qm`` (cut phase), ``cut_leak``, ``cut_lossless_incast``.
   * - 53
     - Statistics without mirror RAMs, every queue lane behind a one-entry skid: under
       saturated replication both copy lanes take a copy every cycle; a read of a
       multicast queue counter takes a slot and fills the copy lanes' skids, which never
       drain (no cycle without a copy), so the next multicast ``Q_CNT`` read or write
       waits for as long as the multicast load lasts (``PREADY`` low without bound).
     - serious
     - Multicast queue counters swept (``stf_csr_cq``): both copy lanes pend in narrow
       accumulators per queue, swept one queue a cycle into one RAM; a register access
       takes the sweep's slot and the row's accumulators, so it never waits for a copy.
       Fate and egress lanes keep the skid: they are busy every cycle only above line
       rate or in a port drain (known issues).
     - ``tb_stf_csr_stats`` copy flood (both copy lanes every cycle, 200 multicast
       ``Q_CNT`` reads back to back, each within the fewest wait states and one snapshot).
   * - 54
     - Reset with stale or random bitmap words (RAM is not reset): if the sweep or a
       claim took a bank's bitmap slot before the word was cleared, the sweep would count
       garbage (audit error), a claim on a stale 1 would be refused and its cell lost,
       and a claim on a stale 0 would be undone by the later clear.
     - serious
     - Words cleared one a cycle from the first cycle of the build; claims and the sweep
       wait until the bank's clear is done; no free before ``o_init_done``. Assertion
       ``a_no_op_before_clear`` in ``stf_fcm_own``.
     - ``unit stf_fcm`` (reset under traffic, then a clean build and traffic); the
       ``make formal`` Verilator run (random RAM at start, reset under traffic every
       2,500 cycles, ``p_fl_audit_quiet``, ``p_fl_no_dbl_alloc``).
   * - 55
     - Frees before claims on a bank's bitmap slot: with two banks free of queued reads,
       each allocated every cycle, one free into such a bank takes its claim's slot, its
       candidates run out and a pipe takes a bank with queued reads (``unit stf_fcm``
       seed 1, cycle 107).
     - minor
     - Four candidates a bank; frees to a bank are held off while its candidates fall to
       3 of 4 or a claim lost its slot in the last cycle; a pending return first.
     - ``unit stf_fcm`` seeds 1 and 2 (one bank free of queued reads for 8 to 32 cycles,
       steering checked every allocation); one-bank storm (bitmap used in 97 % of
       cycles, longest wait of a free 137 cycles).
   * - 56
     - Holders' audit after the bitmap moved to M: a free in S1 was counted as held by
       the unit before M knew its bit; a double free in each of 9 cycles made a standing
       mismatch of 1 and counted an audit error on legal counts (``make formal``
       Verilator run, ``p_fl_audit_quiet``).
     - minor
     - The frees of S1 that M finds set are added to the holders' sum one cycle later.
     - ``make formal`` Verilator run (200,000 cycles, ``p_fl_audit_quiet``).
   * - 57
     - Hold low with frees into the pre-allocated head's bank on the lower slots every
       cycle: the return waits behind them and the pipe keeps its cells past 5 cycles
       (``unit stf_fcm`` seed 2, cycle 18,915).
     - minor
     - A return goes first among the frees of its bank and ahead of the bank's claims.
     - ``unit stf_fcm`` (hold-low returns, 40 rounds).
   * - 58
     - mixed_a (16 ports, 4,096 cells), 9,216-byte lossy permutation at line rate from the
       reset configuration: SHFREE from reset is 990 cells, while 16 queues that each
       hold one frame arriving and one leaving need about 15 × 136 + 64 = 2,104 at
       alpha 1; frames drop ``DT_LIMIT``.
     - serious
     - ``HR_POOL`` at reset also leaves the shared pool two maximum frames a port
       (``room`` = NC − LL_POOL − MIN_RSV − SKID − NPORT × 2 × 72): mixed_a HR_POOL 324,
       SHFREE 2,304; the other builds unchanged (interface specification, "Reset
       defaults").
     - ``unicast_9216`` and ``env_model`` on mixed_a.
   * - 59
     - stf_csr watermarks updated at the rise events (unicast charge, accepted copy,
       HEADROOM charge) instead of a compare of every entry every cycle: each event lane
       needs a mux of the counter and of the watermark over all rows, two 13- to 15-bit
       muxes a row for two lanes against the one compare they remove.
     - medium
     - Kept the compare per entry; the lane form measured 110,981 cells for stf_csr
       against 105,384 (``make synth-unit UNIT=stf_csr BUILD=reduced``). A RAM per lane
       needs a second read port (register reads under a charge every cycle); not built.
     - ``make synth-unit UNIT=stf_csr BUILD=reduced`` (both forms).
   * - 60
     - LOSSLESS_TC written in the first access cycle (one wait state for its rule): a
       permitted write that sets TC 5 lossless with XOFF_TH[5] = 0 sets
       ``o_pfc_xoff`` from a + 1 (a: the cycle with ``PREADY``), where the Lags said
       a + 2; SOPs see the new value a cycle earlier against ``PREADY`` too.
     - medium
     - Lags and Configuration rules state it: ``LOSSLESS_TC`` sets or clears
       ``o_pfc_xoff`` from a + 1; frames whose first beat is accepted in the first
       access cycle f or later use the new value. The model applies the write at the
       end of f.
     - ``reg_write_lag`` (LOSSLESS_TC at a + 1, the others at a + 2);
       ``lossless_tc_window``.
   * - 61
     - The refusal window was stated by the SOP request cycle, which is not seen at the
       ports: a model cannot tell from the ports whether a write in cycle f is refused.
     - low
     - Stated by the first beat: refused while a lossless frame's first beat was
       accepted in f − 6 … f − 1 (skid FIFO empty at its arrival, as for the other lags).
       The model marks lossless SOPs by its request cycle (first beat + 1).
     - ``lossless_tc_window`` (every d = f − request in −2 … 7 reached, PSLVERR from the
       model); ``unit stf_csr`` (a request in each cycle from 3 after to 7 before the
       decision, both pipes, lossless and lossy TC).
   * - 62
     - A lossless frame whose SOP request samples ``LOSSLESS_TC``/``TC_QMAP`` in the 6
       cycles before its first cell is in ``LL_USED``/``HR_USED`` (request + 4 decision,
       + 2 counter registers): a write in that window found both 0, was taken, and a
       TC's next frame went to a third lossless queue of the port.
     - serious
     - The rule also refuses while a lossless SOP request is in the write's first access
       cycle or the 5 before (a shift of one bit a cycle, the requests of the decision
       cycle seen); the write is done at the end of that cycle.
     - ``lossless_tc_window`` (default, reduced); ``unit stf_csr``.
   * - 63
     - stf_qm queue counts moved one cycle behind the events: a cut of q at T with no
       enqueue or job of q at T + 1 would leave the pre-cut counts in place if only the
       lanes wrote back, and a later cut of q would release them a second time.
     - serious
     - The cut is a write-back source of its own: q's entry is written at T + 1 with 0
       plus the deltas of the lanes on q (``stf_qm_cnt``); assertion ``a_cut_clears``.
     - ``unit stf_qm`` (cut phase), ``cut_leak``, ``cut_lossless_incast``, ``ecc_inject``.
   * - 64
     - Lossless sums: an enqueue of the cut cycle meets the slot's clear on the same count
       one cycle later; if the clear won, the frame's cells would vanish and its job
       would take the count below zero.
     - serious
     - The clear is a base of 0 for that cycle's lanes; the enqueue lane writes 0 + its
       cells (``stf_qm_llsum``, removed with row 80); assertion ``a_no_underflow``.
     - ``unit stf_qm`` (cut phase), ``cut_lossless_incast`` (both memories).
   * - 65
     - Slot allocation tests ``ll == 0`` one cycle later than before: back-to-back
       lossless enqueues A (c − 1) and B (c) to one queue could see the queue empty at B.
     - none
     - None needed: allocation runs at c + 1 for B, when the count holds every event up
       to c − 1 (A included), the horizon the previous design had at c. Assertion
       ``a_bound_not_empty`` (a bound slot's queue never reads as empty).
     - ``unit stf_qm``, ``cut_lossless_incast``.
   * - 66
     - No area estimate for the counter rework.
     - minor
     - Measured instead: ``make synth-unit UNIT=stf_qm`` per build, figures in the
       stf_qm section of the microarchitecture.
     - ``make synth-unit UNIT=stf_qm BUILD=reduced`` and default.
   * - 67
     - PFC watchdog with a timer per lossless slot bound to watched queues: both lossless
       queues of a port in storm under a peer that never releases its pause keep both
       slots; after the drain ``LOSSLESS_TC`` moves to two other TCs (accepted, ``LL_USED``
       and ``HR_USED`` 0), the new lossless queue paused by the same peer finds no slot,
       never enters storm, and its PG holds XOFF for good.
     - serious
     - Slot s times the queue of the s-th lossless TC; a ``LOSSLESS_TC`` or ``TC_QMAP``
       write that changes those queues restarts the watchdog (no storm from a + 2, not
       counted, as a clear of ``ENABLE``), so every watched queue has a slot
       (interface specification, "PFC watchdog", Entry and exit; the model likewise).
     - ``watchdog_set_change`` (two queues in storm, set changed, the new TC enters at
       the model's E); ``watchdog_map_change`` (the storm TC mapped away ends the storm).
   * - 68
     - ``stf_sch`` area target (20,000 cells a pipe, reduced): moving only the token
       fractions to a RAM leaves the unit at about 25,000; the plan's further steps had no
       estimate.
     - minor
     - The wheel's RATE and BURST also move to RAM copies (held-row prefetch removed),
       the register copy is written one field at a time and read through one field mux.
       Measured: the register copy, needed because the window answers in the setup
       phase, is 5,400 cells of the 13,700 of ``stf_sch_shp``; the target is not met
       (22,009; known issues).
     - ``make synth-unit UNIT=stf_sch BUILD=reduced PIPE=0``.
   * - 69
     - Plan review of the stf_buf split: the default ``stf_buf_xbar`` holds both data
       crossbars (8 banks) and the data registers, estimated at 42 k cells or more, over
       the 40,000 cells a layout block may hold.
     - medium
     - None needed as measured: 34,646 cells (``make synth-unit UNIT=stf_buf
       BUILD=default``; AND-OR crossbars on one-hot registered selects). Moving the
       pipe-to-bank select into ``stf_buf_bank`` stays the fallback.
     - ``make synth-unit UNIT=stf_buf BUILD=default`` (block table of its report).
   * - 70
     - Plan review: qm to stf_lnk INFO write (+150 ps in ``make synth BUILD=reduced``)
       not closed by one gate level less; stf_qm's write data arrives 29 ps past its
       output budget and stf_lnk adds the SECDED encode and the injection select.
     - low
     - The encoder's overall parity comes straight from the data (one XOR tree, not the
       check bits' tree and then a second), proved equal to the old encoder on every
       unit vector for 12 widths; the injector's lowest-bank prefix runs over a
       memory's banks in stf_lnk (the INFO halves first chained it through the lower
       half's hit, +50.8 ps) and a bank's mask no longer waits on its own write. The
       encode stays on the path; the rest is stf_qm's late write data and enables.
     - ``make synth BUILD=reduced SYN_ONLY="stf_lnk stf_fcm"``: worst +161.4 ps, qm to
       stf_lnk INFO; ``ecc_inject`` (reduced, default).
   * - 71
     - Counter rework of ``stf_adm`` as planned (per-lane read, same-index merge, one adder
       a lane, decoded write-back): the plan priced read mux and write-back at 1.5 cells
       per lane × entry × bit; at about 3.2, 10 PG lanes (P), 7 (HR) and 7 queue lanes give
       ~91 k reduced and ~261 k default against the 80 k / 200 k budgets. Built as planned:
       122,409 cells reduced.
     - medium
     - Each table in two banks by pipe (a PG by its ingress port, a queue by its egress
       port: 7 P, 4 HR, 4 queue lanes a bank), charges as per-entry increments, frame
       lanes summed at ``CCNT_W`` bits: 99,901 cells reduced (+324.0 ps), 274,459 default
       (+185.9 ps). Both budgets are still missed (known issues).
     - ``make synth-unit UNIT=stf_adm BUILD=reduced`` (and ``BUILD=default``); the lane
       sums against the per-entry forms (``a_p_sum``, ``a_hr_sum``, ``a_counter_sums``) in
       the accounting tests on both builds.
   * - 72
     - Counter area, second plan: HR and XOFF per lossless slot and the pipe-1 MIN room
       priced in Yosys generic gates and taken off the ASAP7 total: about 82.5 k reduced
       and 233 k default once both sides are in ASAP7 cells, both over budget.
     - serious
     - HR of a slot kept at ``ADM_HR_W`` = 10 bits (HR_LIMIT ≤ 511, plus the 3 cells the
       SOP sample misses and one frame in progress), asserted by ``a_hr_bound``; figures
       only from the synthesis report. The default build stays over its budget (known
       issues).
     - ``make synth-unit UNIT=stf_adm BUILD=reduced`` and ``BUILD=default``;
       ``a_hr_bound``, ``a_hr_sum`` (slot table against the per-PG form) in the accounting
       tests of every build.
   * - 73
     - Landing checks of the same plan: only the default and reduced suites and the unit
       synthesis; no lint, elaboration, mixed builds or ``stf_adm`` mutants, though the
       slot index (``PPORT_W`` + 1) and the new assertions reach every build.
     - minor
     - Lint (Verilator and slang) and elaboration of every build, the mixed_a and mixed_b
       suites and the ``stf_adm`` mutants run before landing; m08's ``o_pfc_xoff`` line
       kept as written.
     - ``make lint``, ``make elab``; ``dv/run_tests.py`` on all four builds;
       ``run_mutants.py --only 'm0[89]|m10'``.
   * - 74
     - ``mc_node_limit`` default, seed 11: ``stf_qm`` refuses copies for a cycle (write
       rings near full); with only 5 pairs allowed from selection to hand-off, selection
       stalls a cycle and the pair of frame 26241 is tested at 31,399
       instead of 31,398, when C[q] = 157 under a limit of 159: the block takes a copy the
       model refuses. The specification left the stalled case open.
     - serious
     - Outcomes wait in a 16-pair hand-off FIFO (``MC_OUT_DEPTH``) in front of
       ``stf_qm``; selection stalls only with 16 pairs in the tests and the FIFO, which
       needs 12 refused cycles since the FIFO was last empty, each seen at the ports as
       ``tready`` low at both pipes (Lags, copy tests; assertions
       ``a_handoff_stall_refused``, ``a_cpy_refusal_tready``).
     - ``mc_node_limit`` default, reduced and mixed_b; the multicast tests of
       ``tests.list``.
   * - 75
     - ``mc_node_limit`` mixed_b, seed 11: the copy of frame 3017 to queue 74, the second
       copy of the pair tested at 6,483, sees 289 free packet entries in the model, 290 in
       the block; the pair's first copy sees 290 in the model too. The model counted the
       job's pairs left from the port after the pair's first copy, so with an odd count of
       ports left the next job's start, and its entry, came a cycle early for the second
       copy. Neither the release cycle nor the walk lag was wrong.
     - minor
     - The model moves to the next port only after both copies of a pair are tested, so
       both see the schedule of the pair's start (both copies of a pair see the same
       counts).
     - ``mc_node_limit`` mixed_b; the multicast tests of ``tests.list``.
   * - 76
     - ``mc_node_limit`` mixed_b, seed 11, past row 75: the copy of frame 397 to queue 66
       at 6,598 sees one packet entry fewer in the block (limit 141 against C[q] 141, the
       model's 142). The entry came back at the walk start, and the walk waited a cycle
       because the job starting then had to write the table bank it read (the other
       bank's pool empty, as it is most of the time in a 64-byte storm); the
       specification allowed the wait, not seen at the ports.
     - serious
     - The copy tests count a released packet's entry free 4 cycles after its release
       (the earliest walk start's lag) whatever the walker's wait; the table and
       ``MC_FULL`` still take it back at the walk start (Lags, copy tests: free packet
       entries; ``a_pkts_free_ahead``). The model drops its one-walk-a-cycle order.
     - ``mc_node_limit`` mixed_b; the multicast tests of ``tests.list``.
   * - 77
     - ``watchdog_restore`` reduced, the stimulus before the queue was emptied ahead of the
       entry and the pools read back after the exit: ``o_pfc_xoff[1][4]`` low while the
       model had XOFF after a storm exit (4 of 40 fresh seeds). A lossless frame whose
       first beat is accepted in the cycle t of the last egress beat that takes its PG
       out of XOFF went to HEADROOM: the SOP decision read the XOFF flops, XOFF of the
       cycle-1 counters (charges to t − 5, releases before t), where the Lags say t − 4
       and t. Its cells in HR then kept P − HR under XOFF_TH while the model, with the
       frame in LOSSLESS, set XOFF; the storm only set up the traffic.
     - serious
     - The SOP decision takes XOFF of the cycle-2 counters: ``stf_adm_pg`` registers the
       sampled PG and returns that PG's XOFF flop in cycle 3 (``a_sop_xoff_sample``).
       With that change alone applied to the same tree, the 40 seeds pass.
     - ``xoff_sop_lag`` default and reduced; ``watchdog_restore``; ``watchdog_exit_edge``.
   * - 78
     - ``watchdog_exit_edge`` reduced: ``XOFF_CNT[1][4]`` 21, the model's 23. The model
       releases a stormed queue at E, so its XOFF falls there and rises again with new
       frames while the block still holds the drained jumbo and ``o_pfc_xoff`` stays high;
       the test bench counted the model's rises inside the watchdog hold. A PG whose XOFF
       the model did not change in the hold was still compared with the pin.
     - minor
     - Inside the hold (500 cycles plus 16 a drained cell after the drain is taken)
       ``o_pfc_xoff`` of the drained frames' PGs is not compared and ``XOFF_CNT`` takes
       the pin's rises, as in a port drain's open window (every lossless PG while the
       held lossless cells could move ``LL_USED`` across ``LL_FLOOR``); after it the pin
       equals the model again.
     - ``watchdog_exit_edge`` default and reduced (drain rounds); the watchdog tests of
       ``tests.list``.
   * - 79
     - ``soak`` mixed_a 190012: ``PORT_EN`` of port 4 set again while its drain reads a
       25-cell frame; the drain finishes that frame (7 cycles a cell) before the port's
       read context takes the next one, so a frame of another queue waits 70 counted
       cycles against the proposed work gap of 50, which had no case for a drain still
       running after a re-enable.
     - minor
     - The work gap (Latency) does not count until the release of the frame the drain
       took before the write reached the read context; the test bench leaves out that
       stretch as far as it can see it (the port's next beat, the model's held frames,
       their no-wait release).
     - ``soak`` mixed_a 190012 (listed), 190000 … 190019.
   * - 80
     - ``mc_cut_complete``, ``uc_cut_lossy_p``: a cut released the lossy part as one sum
       with no source or TC and lossless cells per ingress port, and told stf_mcr
       nothing. A cut multicast queue's lost copies never completed: their packets kept
       SHARED, MC_USED, P and their table entries, and their cells were neither freed
       nor in LEAKED, so repeated errors ended with multicast refused. A lossy queue's
       lost frames kept P[src][tc] for ever, phantom cells toward XOFF_TH if the TC was
       later made lossless.
     - serious
     - NEXT keeps the successor's tag (a copy's packet; a frame's src, tc, lossless,
       headroom), INFO the predecessor (PREV), within the macros the words had. The cut
       keeps the sum release of U, Umin and SHARED, then walks the queue back from the
       tail by PREV through a low-priority INFO reader and releases each frame (lossless
       U, P, HR; lossy P only) or ends each copy in stf_mcr, the head last from its tag.
       The per-port lossless sums are removed.
     - ``mc_cut_complete`` default (NEXT and INFO) and reduced; ``uc_cut_lossy_p``
       default and reduced; ``unit stf_qm`` and ``qm_cut_pair`` (each walk's releases
       and completions checked frame by frame, completions held by ``i_cpl_ready``);
       ``cut_lossless_incast``, ``watchdog_cut``, ``cut_leak``.
   * - 81
     - Review of the cut walk: a walk that reads the INFO word of a node outside the cut
       chain (the old head's node, freed and reused by a copy of another packet) completes
       that packet once too often; its cells are freed while a copy of it is still queued.
     - serious
     - A queue with a read in flight or a bad word is not ready, so the bad word is
       always the current head's; the walk never reads the head's INFO (the head goes
       last, from its tag) and stops when a node would take the walked cells past the
       captured count.
     - ``unit stf_qm`` (each walk's releases and completions checked frame by frame),
       ``mc_cut_complete``.
   * - 82
     - Review of the cut walk: an uncorrectable word read by the walk itself taken as a
       head-fetch error would cut the queue again, losing the good frames it took since.
     - serious
     - The walk's reads return to the walk only; an uncorrectable one counts in
       ``ECC_UNCORR`` and ends the walk (listed limit: the frames from there to the head
       keep P and HR, their copies never end).
     - ``unit stf_qm``; the limit in known issues (Weaknesses, Queue cut).
   * - 83
     - Review of the cut walk: a walked copy that completes without its queue leaves
       C[q] at the lost copies' count, and the copy check then refuses every copy to q
       for ever; a third completion source would need a third set of count tables (over
       the 16 macros of ``stf_mcr``'s glue).
     - serious
     - The walk's completion carries its queue into the C[q] path and enters a
       completion lane in a cycle stf_rd leaves it idle (stf_rd first).
     - ``mc_cut_complete`` (31 copies held at alpha 2^-5 after the cut, as the model).
   * - 84
     - Review of the cut walk: the walk has no time bound (the INFO memory's
       lowest-priority reader), and a queue that breaks during a walk is cut only after
       it, so its ``Q_CUT`` and LEAKED come late and frames it takes meanwhile are lost.
     - minor
     - None built; listed (Weaknesses, Queue cut time).
     - Known issues.
   * - 85
     - Review of the cut walk: PREV in each entry of the INFO write rings and two tags a
       queue in the per-queue state may take ``stf_qm_wq_info`` past a layout block's
       40,000 cells.
     - cost
     - None yet: measured, ``stf_qm_wq_info`` 50,603 cells (37,866 before), over a block;
       the per-queue state 38,733 and 38,499; listed (known issues, Layout block size).
     - ``make synth BUILD=reduced`` (units' synthesis).
