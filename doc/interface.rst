Stonefish-TM interface specification
=====================================

What is seen at the ports and registers of ``stf_top``. The reference model and the
top-level tests are written from this page alone.

.. contents::
   :local:

Parameters and builds
---------------------

The build is chosen by the file list (``rtl/stf_<build>.f``), which sets the package
parameters by ``+define+``.

============================  =======  ===========  ==========  ==========  ==========
parameter                     default  reduced      mixed_a     mixed_b     symbol
============================  =======  ===========  ==========  ==========  ==========
ports per pipe                8        4            8           4           PPP
cells                         16,384   4,096        4,096       8,192       NC
unicast queues per port       8        4            4           8           QPP
banks                         8        4            8           4           NB
============================  =======  ===========  ==========  ==========  ==========

Fixed: 2 pipes (``NP``), ``NPORT = 2 × PPP`` ports, 8 traffic classes, 2 multicast queues
per port, ``MC_PKTS = 1024`` multicast packets, ``MC_NODES = NC/4`` copy descriptors,
128-byte cells, 1024-bit beats.

Derived widths: ``PORT_W = log2(NPORT)``, ``PPORT_W = log2(PPP)``.

Global port ``g`` belongs to pipe ``g / PPP`` and is port ``g % PPP`` within it.

Queues
~~~~~~

===============  ============================================  ===========================
queue            index                                         fed by
===============  ============================================  ===========================
unicast          ``port × QPP + TC_QMAP[tc]``                  unicast frames
multicast        ``NPORT × QPP + port × 2 + TC_MCQMAP[tc]``        multicast copies
===============  ============================================  ===========================

A TC is *lossless* when its bit is set in ``LOSSLESS_TC``; its priority group (PG) is the
TC itself.

Ports
-----

All signals are synchronous to ``i_clk`` (425 MHz), sampled on its rising edge. Arrays
are packed, index 0 in the low bits. Reset values apply while ``i_rst_n`` is low and in
the first cycle after.

=====================  ===  ======================================  =========  =====================
port                   dir  width                                   reset      notes
=====================  ===  ======================================  =========  =====================
``i_clk``              in   1                                                  the only clock
``i_rst_n``            in   1                                                  synchronous, active low
``i_ig_tvalid``        in   NP                                                 ingress, per pipe
``o_ig_tready``        out  NP                                      0          low until init done
``i_ig_tdata``         in   NP × 1024
``i_ig_tkeep``         in   NP × 128
``i_ig_tlast``         in   NP
``i_ig_tuser``         in   NP × (1 + NPORT + 3 + PORT_W)                      see below
``o_eg_tvalid``        out  NP                                      0          egress, per pipe
``i_eg_tready``        in   NP
``o_eg_tdata``         out  NP × 1024
``o_eg_tkeep``         out  NP × 128
``o_eg_tlast``         out  NP
``o_eg_tdest``         out  NP × PPORT_W                                       port within the pipe
``o_eg_tuser``         out  NP × (1 + 1 + 3 + PORT_W)                          see below
``i_eg_credit``        in   NPORT                                              one cell credit a pulse
``o_pfc_xoff``         out  NPORT × 8                               0          XOFF request per TC
``i_pfc_pause``        in   NPORT × 8                                          received pause state
``i_psel`` …           in                                                      APB4, 16-bit address
``o_prdata``           out  32                                      0
``o_pready``           out  1                                       0
``o_pslverr``          out  1                                       0
``o_init_done``        out  1                                       0          free lists built
``o_irq``              out  1                                       0          level, see IRQ_STATUS
=====================  ===  ======================================  =========  =====================

Ingress AXI4-Stream
~~~~~~~~~~~~~~~~~~~

One beat is one 128-byte cell; a frame is the beats up to and including ``tlast``.

* ``tkeep`` is all ones on every beat but the last; on the last it is contiguous from byte
  0 and not zero. Anything else is *malformed tkeep*.
* ``tuser`` = ``{err, bitmap[NPORT], tc[3], src[PORT_W]}`` (MSB first). ``src``, ``tc``
  and ``bitmap`` are taken from the first beat; ``err`` from the last beat. On other beats
  they are ignored.
* ``src`` is the global ingress port. It must belong to the pipe; otherwise the frame is a
  bad-sideband drop.
* ``bitmap`` one bit set: unicast to that port (its own source port allowed). Two or more
  bits: multicast. Zero: bad sideband. A lossless TC with two or more bits: bad sideband.
* A beat is *accepted* in a cycle with ``tvalid`` and ``tready`` high. ``tready`` is
  registered and does not depend on ``tvalid`` in the same cycle. It is low during reset
  and until ``o_init_done``, while ``CTRL.IG_EN`` of the pipe is clear, and while the
  block's internal limits need it (rollback ring near full, queue manager write queues
  near full).
* Length = 128 × (beats − 1) + popcount(last ``tkeep``). Runt: < 64 bytes. Giant: > 9,216
  bytes; storing stops at 72 cells and the rest of the frame is discarded.
* Integration rule: after ``i_rst_n`` the upstream pipeline starts at a frame boundary.
  Clearing ``IG_EN`` takes effect at the next frame boundary of that pipe (a frame in
  progress is taken whole).

Egress AXI4-Stream
~~~~~~~~~~~~~~~~~~

* One cell per beat, ``tdest`` = egress port within the pipe, constant over a frame.
  Beats of different ports interleave; each port's beats are in order and each frame is
  whole (all its beats, ``tlast`` on the last).
* ``tkeep`` all ones except the last beat, whose ``tkeep`` covers the length's remainder
  (all ones when the length is a multiple of 128).
* ``tuser`` = ``{err, ecn_ce, tc[3], src[PORT_W]}``, valid on every beat of the frame.
  ``ecn_ce`` requests the CE mark (the egress pipeline applies it to ECN-capable
  packets). ``err`` is set only on a last beat, when the frame was cut short inside the
  block (uncorrectable link word, or its port disabled while it was being sent; the rest
  of it is then drained without credits): the beats sent are the frame's first cells.
* Port disable (``PORT_EN`` bit cleared, access phase in cycle w): the port's frames are
  dequeued as drains from w + 1 on, those enqueued after w too (admitted by SOP decisions
  of first beats before w, or copies of pairs selected before w + 1). The disable reaches
  the port's read context in w + 2, or in the first later cycle with no read grant or read
  return for the port. A frame
  whose cells have all been read for sending by then is sent whole, without ``err``, and
  counted as sent (``TX_FRAMES``, ``TX_BYTES``, not ``DRAIN_DISABLED``); so is one with
  only its last cell unread and none of its beats still in the read reorder buffer. Such
  frames were dequeued for sending before the write, hold at most the port's credits in
  cells, and leave in queue order ahead of the port's other frames, their first beats
  possibly after w (read loop and reorder buffer: about 26 cycles with ``tready`` high,
  later under back-pressure). The next frame being sent, if any, is cut (``err`` on its
  last sent beat, ``DRAIN_DISABLED``); the others drain whole.
* A ``PORT_EN`` write (access phase in cycle w, set or clear) is seen by the SOP decision
  of a frame whose first beat is accepted at w or later, and by replication from the pair
  selected at w + 1 (copy tests at w + 2; for the k-th pair of a job, z + 8 + k ≥ w + 1
  with no stall or job ahead). A copy of an earlier pair to a port just disabled is
  enqueued and then drained; one to a port just enabled is suppressed (``SUP_DIS``).
* Setting the bit again before the drain ends: a frame the drain has taken drains to its
  end; the port's other frames are sent normally, in queue order (as at a storm exit).
  Software that needs the port empty waits for ``QDEPTH`` 0 of its queues first.
* ``tvalid`` does not wait for ``tready``; payload and sideband are held while ``tvalid``
  and not ``tready``.

Port drain
~~~~~~~~~~

A disabled port's frames leave through its read context as drains: chosen as for sending
(SP over DWRR, deficits charged) with pause and shapers ignored, one frame at a time, each
cell read along its chain with one read in flight, without credit, reorder-buffer slot or
egress beat. A pipe grants one read a cycle, sent or drained, in calendar order. With w the
access phase of the write that clears the bit, and no wait:

=========================  ==================================================================
event                      earliest cycle
=========================  ==================================================================
first drain dequeue d      w + 2 (none of the port in w + 1), and after the cycle in which
                           the port's frame in progress had its last read granted
next dequeue of the port   the cycle after the last read grant of the frame before, and d + 4
first read grant           d + 2
next read grant            return of the frame's previous read + 1; return = grant + 6, so
                           7 cycles a cell
last read grant            also after the return of the previous frame's last read
release x                  r + 2 (unicast), r + 1 (copy), r the return of the last read
=========================  ==================================================================

* Release in cycle x: the frame's whole charge leaves as an egress release whose last beat
  is accepted in x, with every lag of that release (Lags: SOP decisions from t = x + 1,
  SHFREE from t = x + 3, ``o_pfc_xoff`` and ``QDEPTH`` likewise; a copy completes then). x is the
  first cycle from r + 2 (r + 1) in which the pipe has no egress release, a unicast
  frame's last free has been taken by the free-cell manager in an earlier cycle, and the
  pipe's earlier drained frames have released: a pipe releases its drained frames in the
  order of their last returns, a port in its drain order, a queue in queue order.
* So in a pipe with no other read and no cell write to the frame's banks, the first
  drained frame of n cells, its port idle at w, releases at x = w + 7n + 5.
* Waits, none seen at the ports: a dequeue waits for the pipe's other ports (one a cycle)
  and for DWRR visits (a cycle each) and the next head of a queue; a grant waits for the
  pipe's other ports and for room in the bank's read queue; a read waits in its bank for
  cell writes and older reads of the pipe; a free waits for the free-cell manager. Each
  delays the events after it, so the figures are lower bounds and the order is exact;
  ``QDEPTH`` shows each release.

Credits
~~~~~~~

Each port starts with ``CREDIT_INIT[port]`` cell credits (reset 8). A cell read for a
port takes one credit; a pulse on ``i_eg_credit[port]`` returns one. Returns that would
exceed ``CREDIT_INIT`` are dropped and counted (``CREDIT_OVF``). One credit per port is
kept for ending a frame on a disabled port: a read of a frame being sent is granted
only while two or more credits are left, and the read that ends the frame on a disabled
port (its cut last sent beat, or its last cell) may take the kept one, so a port whose
MAC has stopped returning credits still ends its frame. Drain
reads take no credit. The documented minimum ``CREDIT_INIT`` for line rate is 5 (4 for
the credit loop and the kept one). A write to ``CREDIT_INIT`` changes the limit at once;
credits in use are kept. The MACs are reset with the block (their FIFOs empty).

PFC
~~~

* ``o_pfc_xoff[port][tc]`` is high while PG (port, tc) is in XOFF (accounting section). It
  is set within 4 cycles of the charge of the cell that crossed the threshold.
* ``i_pfc_pause[port][tc]`` is the pause state the port's MAC received. While it is high,
  no new frame of that TC is chosen on that port; a frame already started is finished.
  The TC is the one of the frame at the head of the queue (a TC-to-queue map change cannot
  release a paused frame). Pause bound: a frame of a paused TC starts at egress at most
  ``PAUSE_BOUND = 50`` cycles after the pause rises, counting only cycles in which the
  pipe's ``tready`` is high and the port holds two or more credits (one is kept, Credits;
  derivation below).

Latency
~~~~~~~

On an idle block the first egress beat of a frame is valid within 40 cycles of its last
ingress beat being accepted (target). Budget: ingress 5, queue 2, scheduler 4, read loop 7,
ROB and egress register 2: 20 uncontended; calendar wait ≤ 8 and ROB order ≤ 6 when the
pipe's other ports are loaded: 34.

Pause bound derivation: pause into the choice 3, dequeue to job 1, calendar 2 × PPP = 16,
bank queue wait 6, read loop 7, ROB behind older reads 15, egress register 2: 50.

Work gap (proposed figure, not yet agreed): a port that has a unicast frame in a queue whose
head frame's TC is not paused, that frame's last ingress beat accepted 7 or more cycles
before (ingress 5, queue 2), and two or more credits (one is kept), offers a beat within
``WORK_GAP = 50`` cycles, counted as the pause bound counts (cycles with the pipe's
``tready`` high). 50: the pause bound's path from the choice to the egress register.
After a port is enabled again while its drain runs (Egress AXI4-Stream), the gap does not
count until the release of the frame the drain took before the write reached the read
context (Port drain: 7 cycles a cell); the port's other frames wait for that context.

Ordering
--------

* Frame order of a unicast queue = order of the frames' last-beat acceptance at ingress;
  in the same cycle pipe 0 first.
* A multicast queue holds copies in the same order (the order jobs reach replication).
* Multicast copies never enter a unicast queue, so unicast and multicast frames to one
  port and TC may leave in either order relative to each other.
* Nothing is lost or duplicated: every admitted frame leaves once per planned copy, except
  when a memory error is reported (error containment).

Admission and drop reasons
--------------------------

A frame gets one fate at its first beat (SOP) and may still be dropped at its last beat
(EOP). A dropped frame is counted once, with the first reason that applies:

====  ======================  =====  ==================================================
code  reason                  when   condition
====  ======================  =====  ==================================================
1     ``BAD_SIDEBAND``        SOP    src not of the pipe, empty bitmap, lossless TC with
                                     two or more bitmap bits
2     ``PORT_DISABLED``       SOP    unicast to a port whose ``PORT_EN`` bit is clear
3     ``WATCHDOG``            SOP    unicast to a queue in storm (PFC watchdog)
4     ``HEADROOM``            SOP    lossless, PG in XOFF, and HR[i][g] ≥ HR_LIMIT or
                                     HR_USED ≥ HR_POOL
5     ``DT_LIMIT``            SOP    lossy unicast: Umin[q] ≥ QMIN[q] and
                                     U[q] − Umin[q] ≥ alpha[q] × SHFREE; multicast:
                                     MC_USED ≥ alpha_mc × SHFREE
6     ``WRED``                SOP    lossy unicast, WRED drop verdict (WRED and ECN)
1     ``BAD_SIDEBAND``        EOP    malformed tkeep on any beat
5     ``DT_LIMIT``            EOP    admitted only by its MIN and reached SHARED
                                     (Buckets); storing stopped after that cell
7     ``NO_CELL``             EOP    no cell could be allocated for a beat
8     ``MC_FULL``             EOP    multicast job FIFO or packet table full
9     ``GIANT``               EOP    length > 9,216
10    ``RUNT``                EOP    length < 64
11    ``ERROR``               EOP    ``err`` on the last beat
12    ``DRAIN_WATCHDOG``      —      frame drained from a queue in storm (PFC
                                     watchdog); counted when its last cell is freed
13    ``DRAIN_DISABLED``      —      unicast frame drained from a disabled port, or cut
                                     by the disable while being sent (not in
                                     ``TX_FRAMES``); counted when its last cell is freed
====  ======================  =====  ==================================================

SOP reasons are checked in code order 1 … 6; EOP reasons in the order of the table. A
frame dropped at SOP takes no cell. A frame dropped at EOP is rolled back: its cells are
freed and its tallies released. For alpha < 1 each product is the count shifted right
(rounded down).

Multicast copy outcomes are not frame drops: a copy to the source port or to a disabled
port is suppressed (``SUP_SRC``, ``SUP_DIS``); a copy whose queue check fails is dropped
(``CPY_DROP``; of those, ``CPY_WRED`` refused by WRED, WRED and ECN). Per copy, the queue
check is: C[q] < alpha[q] × free copy nodes, C[q] <
alpha[q] × free packet entries, and U[q] < alpha[q] × SHFREE, with C[q] the copies queued
in q (a copy holds its node until its last egress beat; a packet holds its entry from
its job start until its release; the cycles each test sees: Lags, copy tests).

Accounting contract
-------------------

Cell counters
~~~~~~~~~~~~~

================  ==========================================================
counter           meaning
================  ==========================================================
U[q]              cells queued for queue q (frames not yet released; copies
                  count their packet's cells)
Umin[q]           cells of unicast queue q charged to its MIN bucket
SHARED_USED       cells in the shared pool (lossy unicast past MIN, multicast)
MC_USED           cells of multicast packets not yet released
P[i][g]           cells from ingress port i and PG g not yet released
HR[i][g]          of those, cells in HEADROOM (lossless PGs)
LL_USED           cells in the LOSSLESS pool
HR_USED           cells in HEADROOM, all PGs
MIN_RSV           Σ over unicast queues of max(QMIN[q], Umin[q]): MIN space,
                  used or not
LEAKED            cells lost to an uncorrectable memory error whose accounting
                  is released or was never charged (error containment);
                  cleared only by reset
RECLAIM           cells of released multicast packets that the reclaim walker
                  has not freed yet
================  ==========================================================

``SHFREE = NC − max(LL_POOL, LL_USED) − max(HR_POOL, HR_USED) − MIN_RSV − SHARED_USED −
LEAKED − max(0, RECLAIM − RECLAIM_ALLOW) − SKID``, taken as 0 when negative, with ``SKID =
2 × (72 + 4 + 2) + 4 + 2 × 78 + RECLAIM_ALLOW`` cells: frames in progress, pre-allocated
cells, rollback rings and the multicast reclaim backlog. ``RECLAIM_ALLOW = NC / 32``; SKID
is 828 in the default build, 444 in reduced and mixed_a, 572 in mixed_b.

* A cell that moves a queue's MIN from unused to used leaves SHFREE unchanged: lossy
  unicast holds at most MIN_RSV + SHARED_USED cells.
* While RECLAIM stays within RECLAIM_ALLOW (register ``RECLAIM`` shows it and its peak)
  SHFREE does not depend on the walker; past it, the excess is taken from the shared
  pool, so admission stays safe but is no longer predicted exactly.
* A lossless pool used past its size (frames in progress when XOFF is set, a peer that
  ignores XOFF) is taken from the shared pool, not from the physical free cells.
* LEAKED takes lost cells out of the shared pool in the cycle the loss is found, which is
  at or before the release of their accounting, so accounting never falls below physical
  use.

Buckets
~~~~~~~

Each stored cell is charged to one bucket when it is written:

==================  =========================================================
frame               bucket
==================  =========================================================
lossy unicast       MIN while Umin[q] < QMIN[q], else SHARED
lossless unicast    per frame: LOSSLESS when its PG was not in XOFF at the
                    frame's SOP decision, else HEADROOM
multicast           SHARED
==================  =========================================================

* A lossless frame keeps its SOP bucket for all its cells. The frame in progress when
  XOFF is set therefore lands in LOSSLESS (P − HR may pass XOFF_TH by up to 71 cells), and
  HEADROOM holds only frames that start after XOFF: at most the 850-cycle peer response
  (84 cells of 129-byte frames) plus the one frame the peer finishes (72), about 157 of
  the 193 cells.
* A lossy unicast frame is *MIN-only* when its SOP decision admitted it by the MIN test
  alone (Umin[q] < QMIN[q] and U[q] − Umin[q] ≥ alpha[q] × SHFREE). Its cells go to MIN
  as usual; its first cell charged to SHARED is its last stored cell: storing stops, the
  frame is dropped at EOP with ``DT_LIMIT`` and rolled back (that cell included). So a
  queue below its MIN cannot take a jumbo from an exhausted shared pool.

Every cell also adds 1 to U[q] (unicast) and P[src][tc]; multicast cells add 1 to
MC_USED. Two charges in one cycle to the same queue: pipe 0's is counted first.

XOFF(i,g) for a lossless PG is set when P − HR ≥ XOFF_TH[g] or LL_POOL − LL_USED <
LL_FLOOR, and cleared when HR = 0, P ≤ XON_TH[g] and LL_POOL − LL_USED ≥ LL_FLOOR.

Releases
~~~~~~~~

======================  ===================  ============================================
frame                   released at          what
======================  ===================  ============================================
lossy unicast           last egress beat     U and P by all cells, Umin by its MIN
                        accepted             cells, SHARED by the rest
lossless unicast        last egress beat     U, P by all cells; HR of the PG first (down
                        accepted             to 0), LL_USED by the rest; HR_USED likewise
multicast copy          last egress beat     U[q] by the packet's cells
multicast packet        its completion,      SHARED, P and MC_USED by all its cells, at
                        fixed lag            once (below)
dropped at EOP          last ingress beat    its tallies, as for its kind
drained (port disabled  last cell freed      as for its kind; a frame cut by the disable
or cut by it, or queue  (copy: last read)    is not released by its last sent beat
in storm)
lost to a queue cut     the cut, then its    the queue's lossy frames and copies: U,
                        frame or copy in     Umin, SHARED at once; then each frame: P (a
                        turn, no fixed lag   lossless one also U and HR); each copy
                                             completes as if sent (Error containment)
======================  ===================  ============================================

Lags
~~~~

All lags are in cycles. Let ``t`` be the cycle the frame's first beat is accepted. Its SOP
decision sees:

* U, Umin, P, HR, LL_USED, HR_USED, MC_USED and XOFF: every charge of a beat accepted at
  or before ``t − 4``; every egress release whose last beat was accepted at or before
  ``t − 1``; every EOP rollback of a frame whose last beat was accepted at or before
  ``t − 6``.
* SHFREE: the same events two cycles older (``t − 6``, ``t − 3``, ``t − 8``).
* A multicast packet completes when its last copy does and its replication has ended. A
  sent copy completes at its last egress beat; a packet's release applies 5 cycles after
  the release of that copy's U[q] (so the SOP decision at ``t`` sees packets whose last
  copy's last beat was accepted at or before ``t − 6``; SHFREE ``t − 8``). A copy lost to a
  queue cut completes when the cut reaches it, with no fixed lag. A packet with no
  copy enqueued (all suppressed or refused) completes when replication of its job ends;
  with no other multicast job waiting, the SOP decision at ``t`` sees its release when
  its last ingress beat was accepted at or before ``t − MC_NOCOPY_LAG``, with
  ``MC_NOCOPY_LAG = 15 + ⌈n/2⌉`` for a bitmap of n ports (16 for two, 23 for sixteen);
  behind other jobs it is later. Replication takes a job's bitmap two ports a cycle
  in port order; each copy's check uses U[q] and SHFREE as replication reaches it.
* Multicast job FIFO, with z the cycle a kept multicast frame's last beat is accepted:

  ================  ==========================================================================
  figure            value
  ================  ==========================================================================
  depth             8 jobs (the job being replicated not counted)
  job enters        its EOP decision, z + 6; counted from z + 7; its packet entry is promised
                    then (MC_FULL's packet-table test) and taken from the table at job start
  job start         z + 7 with the replicator idle, else the cycle the job ahead selects its
                    last pair; the entry frees at the start (not at the last pair)
  pairs             first pair selected at start + 1 (z + 8 idle), one pair of bitmap ports a
                    cycle in port order; a pair's copy-node and packet-entry tests 1 cycle
                    later, its U[q]/SHFREE check at stf_adm 2 cycles later, its outcome 6
  ``MC_FULL``       the EOP decision at z + 6 refuses the frame when, at the start of z + 6,
                    the FIFO holds 7 or more jobs (2 entries kept for the two pipes' EOPs of
                    one cycle: jobs whose EOP was at z + 5 or before and not started by z + 5),
                    or fewer than 2 packet entries are free and not promised to such jobs
  ================  ==========================================================================

  Copy tests of a pair tested at c (its k-th pair at z + 9 + k with no stall or job
  ahead); both copies of a pair see the same counts:

  ===================  =========================================================================
  count                what the tests at c see
  ===================  =========================================================================
  free copy nodes      a node taken by each copy that passed the tests of a pair tested at
  and C[q]             c − 2 or before (not the pair tested at c − 1, not the pair's other copy);
                       a copy refused by its U[q] or WRED check (pair tested at c') holds its
                       node and its C[q] until c' + 5, free from c' + 6; a sent copy's node and
                       C[q] back when its last egress beat was at c − 4 or before; a copy lost
                       to a queue cut, some cycles after the cut reaches it (no fixed lag)
  free packet          taken at job start s, seen from s + 1 (a job's pairs see their own entry
  entries              taken); back 4 cycles after the packet's release: last copy's last
                       egress beat at c − 10 or before, or, for a packet with no copy
                       enqueued, its last pair tested at c − 11 or before, however long the
                       packet waits for the reclaim walker (the table itself takes the entry
                       back when the walk starts)
  ===================  =========================================================================

  Replication stalls, and no pair is selected, while fewer copy nodes are free than this
  pair and the one before it may take, or while 16 pairs are between selection and their
  copies' hand-off to the queue manager; a job start also waits for a free packet entry in
  the table bank it writes. The figures above time replication only when none occurs (as
  ``MC_NOCOPY_LAG`` does). Outcomes wait for the queue manager in a hand-off FIFO, so a
  copy it refuses (write queues near full) moves no test: the hand-off stall needs 9
  cycles of such refusals since the FIFO was last empty, and each refusal holds ``tready``
  low at both ingress pipes the cycle after. A run in which both pipes' ``tready`` are low
  together in fewer than 9 cycles after ``o_init_done`` has no hand-off stall. The other
  two stalls are not seen at the ports.
* The reclaim walker frees a released packet's cells afterwards (RECLAIM above). A
  packet's release raises RECLAIM by its cells in the cycle its SHARED_USED release
  reaches SHFREE (SOP decision at t: last copy's last beat at t − 8 or before), so SHFREE
  gains min(cells, max(0, RECLAIM_ALLOW − RECLAIM)) then, RECLAIM as before the release;
  the rest comes back one cell per walker free. SHFREE sampled in cycle s takes RECLAIM as
  it stands in s − 3 (the register's value at t − 1 for a SOP decision with first beat at
  t, at c − 2 for the U[q] check of a pair tested at c); a walker free lowers RECLAIM 2
  cycles after it reaches the free-cell manager, so SHFREE 5. A walk starts 2 cycles after
  the release applies at the earliest; its frees are not seen at the ports. A leak report lowers
  RECLAIM as LEAKED takes its cells, which SHFREE sees 2 cycles before RECLAIM's drop.
* A disabled port's drained frames release as Port drain says: in a known order, each as an
  egress release in a cycle at or after a stated earliest one, the waits not seen at the
  ports. P, HR and XOFF of their PGs, ``LL_POOL − LL_USED`` against ``LL_FLOOR`` (XOFF of
  every lossless PG) and SHFREE follow the releases, so between that cycle and the
  ``QDEPTH`` read that shows a release they are known only between bounds. A drained
  lossless frame takes its HEADROOM share as HR stands in its release cycle, which that
  read does not show, so HR, ``HR_USED`` and ``LL_USED`` can stay between bounds after it
  until they are read (``PG_CELLS``, ``HR_USED``, ``LL_USED``).

A beat's charge happens 5 cycles after it is accepted; its bucket uses the counters as
they stand at the start of that cycle (including the same frame's earlier cells, and pipe
0's charge of the same cycle for pipe 1), not releases of the same cycle. A lossless
frame's bucket is fixed by the XOFF state its SOP decision sees.
These lags hold for every beat: the ingress skid holds one beat and never backs up.

* Releases of one cycle to one lossless PG together take min(HR, their cells) from
  HEADROOM as HR stood at the start of that cycle; a HEADROOM cell charged in the same
  cycle stays in HR.
* A pool or threshold write whose access phase (``PREADY`` high) is cycle ``a``: ``LL_POOL``
  and ``HR_POOL`` are in SHFREE (the register and SOP decisions) from cycle ``a + 3``;
  ``XOFF_TH``, ``XON_TH``, ``LL_FLOOR`` and ``LL_POOL`` set or clear ``o_pfc_xoff`` from
  cycle ``a + 3``, ``LOSSLESS_TC`` from ``a + 2`` (written in the cycle before ``PREADY``,
  Configuration rules); ``HR_LIMIT``, ``HR_POOL`` (HEADROOM test) and
  ``ALPHA_MC`` apply to SOP decisions that sample (``t + 2``) in cycle ``a`` or later,
  ``QCFG`` alpha to those that sample in ``a + 1`` or later.
* A QMIN write: a lowered QMIN applies to the MIN bucket and the SOP test the cycle after
  the register write takes effect; a raised one, and MIN_RSV for either change, 4 cycles
  after it (one more per further queue changed at once). Tests that check SHFREE exactly
  leave QMIN at its value from reset.

Reset defaults
~~~~~~~~~~~~~~

================  =================================  =========  =========  =========  =========
register          formula                            default    reduced    mixed_a    mixed_b
================  =================================  =========  =========  =========  =========
LL_POOL           NC / 8                             2,048      512        512        1,024
HR_POOL           min(NPORT × 2 × 193, 2 × NC / 5,   6,176      1,638      324        3,088
                  room)
XOFF_TH[g]        LL_POOL / 16                       128        32         32         64
XON_TH[g]         XOFF_TH / 2                        64         16         16         32
LL_FLOOR          LL_POOL / 8                        256        64         64         128
HR_LIMIT          193                                193        193        193        193
QMIN[q]           0 if fed only by lossless TCs,     0 / 8      8          8          0 / 8
                  8 else (queue sel 3, 4 at QPP 8)
alpha, alpha_mc   2^0                                1          1          1          1
LOSSLESS_TC       TC 3 and 4                         0x18       0x18       0x18       0x18
TC_QMAP[tc]       tc × QPP / 8                       tc         tc/2       tc/2       tc
TC_MCQMAP[tc]     tc ≥ 4                             0xF0       0xF0       0xF0       0xF0
CREDIT_INIT       8                                  8          8          8          8
QUANTUM[q]        9,216 bytes                        9,216      9,216      9,216      9,216
SP[q]             0 (all DWRR)                       0          0          0          0
CAL[p][s]         s mod PPP                          …          …          …          …
================  =================================  =========  =========  =========  =========

SHFREE from reset (MIN_RSV = 8 × unicast queues with QMIN 8: QPP 8 leaves out queues 3 and
4 of each port, fed only by TC 3 and 4; at QPP 4 every queue has a lossy TC): default
16,384 − 2,048 − 6,176 − 768 − 828 = 6,564; reduced 4,096 − 512 − 1,638 − 256 − 444 =
1,246; mixed_a 4,096 − 512 − 324 − 512 − 444 = 2,304; mixed_b 8,192 − 1,024 − 3,088 − 384
− 572 = 3,124. ``room`` = NC − LL_POOL − MIN_RSV − SKID − NPORT × 2 × 72 leaves the shared
pool two maximum frames a port (one arriving, one leaving), so lossy line-rate traffic of
every size is carried at reset; it binds in mixed_a only. The small builds oversubscribe the
headroom pool: they guarantee 193 cells of headroom to as many PGs at once as HR_POOL / 193
(mixed_a: one).

Scheduling
----------

Per egress port: queues with ``SP`` set are served first, highest queue index first;
the rest share by DWRR with byte deficits: each visit adds ``QUANTUM[q]`` to the queue's
deficit when its head frame does not fit, and a frame is sent when its length is within the
deficit. A queue keeps its deficit while it is empty (less than one quantum plus one
frame). A queue is eligible when nonempty and the TC of its head frame is not paused on
the port. Multicast queues of a port take part like its unicast queues. Over any window of
whole DWRR rounds, each backlogged DWRR queue's bytes are within one maximum frame (9,216)
of its quantum share.

Calendar: per pipe, 2 × PPP slots ``CAL[p][s]``; each cycle the slot's port is granted a
cell read if it has work, a credit and room, else the next eligible port round-robin.

Shapers
-------

Every queue (unicast and multicast) and every port has a token bucket. A queue is
eligible only while its own bucket and its port's bucket conform; drain reads ignore both.

Bucket
~~~~~~

==========  ==================================================================
quantity    definition
==========  ==================================================================
tokens T    signed, bytes with 19 fraction bits (unit 2^-19 byte)
RATE        [21:0], unit 2^-19 byte a cycle; 0 = unlimited (reset)
BURST       [17:0], bytes, cap of T (reset 16,384; up to 262,143)
OVERHEAD    [7:0], bytes added to every frame's length in a charge (reset 20)
conform     T ≥ 0, or RATE unlimited
charge      len + OVERHEAD bytes (len: the frame's bytes on the stream)
==========  ==================================================================

Software computes ``RATE = round(R × 65,536 / 425,000,000)`` for R in b/s (at 425 MHz a
cycle's 2^-19 byte is 6.485 kb/s). 10 Mb/s is 1,542; 100 Mb/s 15,420; 25 Gb/s 3,855,059
(``0x3A_D2D3``); ``0x3F_FFFF`` is 27.20 Gb/s. The rounding error is at most 3.25 kb/s:
0.0033 % at 100 Mb/s, 0.033 % at 10 Mb/s. A rate that rounds to 0 is written as 1.

An unlimited bucket always conforms, is never charged, and the wheel holds its T at
BURST; so a bucket unlimited for K cycles or more starts full when given a rate. From reset
every bucket is unlimited with T = 16,384 and the scheduler behaves as without shapers.

Refresh wheel
~~~~~~~~~~~~~

Each pipe's buckets are refilled by a wheel that visits one bucket a cycle and comes
round every ``K`` cycles, adding ``K × RATE`` at each visit:

    T ← min(T + K × RATE, BURST)

=====================================  =======  =======  =======  =======
                                       default  reduced  mixed_a  mixed_b
=====================================  =======  =======  =======  =======
buckets per pipe, PPP × (QPP + 3)      88       28       56       44
K = 2^⌈log2(buckets)⌉, cycles          128      32       64       64
largest refill step (RATE 0x3F_FFFF)   1,024 B  256 B    512 B    512 B
=====================================  =======  =======  =======  =======

Bucket order on the wheel of pipe p (local port i = g − p × PPP, k = queue within the
port: unicast 0 … QPP − 1, then multicast QPP and QPP + 1): queue bucket ``i × (QPP + 2)
+ k``, port bucket ``PPP × (QPP + 2) + i``; slots from PPP × (QPP + 3) up to K − 1 are
idle. Bucket b is written at the end of every cycle c with c ≡ b + 1 (mod K), c counted
from 0 at the first cycle with ``i_rst_n`` high.

When a refill and a charge of the same bucket fall in one cycle, the refill applies first
(with its cap), then the charge. A BURST write below T takes effect at the bucket's next
visit (within K cycles).

Error bound. With R_B = RATE × 2^-19 bytes a cycle, tokens lag a continuous refill by less
than ``K × R_B`` bytes, so a frame leaves at most K cycles (301 ns on the default build)
later than a continuous bucket would let it. With ``L = 9,216 + OVERHEAD``, the bytes
charged to one bucket over any n consecutive cycles are at most

    R_B × (n + K) + BURST + L

and, while no refill in the window is cut by the cap (a backlogged queue whose bucket is
its only limit, with ``BURST ≥ K × R_B + L``), at least

    R_B × (n − K) − BURST − L.

Conformance and charge timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ==================================================================
cycle    what happens (dequeue of a frame at cycle d)
=======  ==================================================================
d − 1    the choice is made with the conform bits as they stand in this cycle
         (T written up to the end of d − 2): a one-cycle lag, as for pause
d        dequeue (``stf_sch`` to ``stf_qm``)
d + 1    a bucket unlimited in this cycle (RATE written up to the end of d) is not
         charged; the charge takes OVERHEAD as it stands in this cycle
d + 2    charge written at the end of the cycle: both buckets −= len + OVERHEAD
d + 3    the port's next choice sees the charge
=======  ==================================================================

So at most one frame per port is dequeued on a bucket's conformance before its charge
applies, and T ≥ −L (≥ −2L after a RATE write between a dequeue and its charge). A frame longer than BURST still goes (T ≥ 0 suffices) and drives T down
to as low as −L; the queue then waits until the refills bring T back to 0, so long frames
leave at the shaped rate too.

Interplay
~~~~~~~~~

* A dequeue charges both buckets, also the one that did not hold it back.
* Strict priority: a non-conforming SP queue is skipped; the highest conforming eligible
  SP queue is served, else DWRR.
* DWRR: a non-conforming queue is not in the round: the pointer passes it and it earns no
  quantum; its deficit is kept. The share statement (Scheduling) holds among the queues
  that are backlogged and conforming throughout the window.
* Port bucket: while it does not conform none of the port's queues is eligible.
* Pause: a paused queue is not served; its bucket keeps refilling up to BURST, so after
  the pause it may send BURST + L bytes at once. The pause bound is unchanged (shapers only
  remove eligibility).
* Drain: a disabled port's queues, and queues drained by the PFC watchdog, are eligible
  whatever their buckets, and their dequeues charge nothing.
* Multicast copies are charged to their multicast queue's bucket and their port's.

Registers
~~~~~~~~~

``SHP_*`` in the register map, in the ``stf_sch`` window; each pipe's ``stf_sch`` answers
for its own queues and ports, and both hold ``SHP_OVERHEAD`` (pipe 0 answers its reads).
A write applies at the end of the APB access phase (cycle w); conformance uses a new
RATE from cycle w + 1, a refill written at the end of cycle w + 2 or later uses the new
RATE and BURST, and a charge uses it as stated above. Queues and ports beyond the build's, and unlisted addresses of the
window, read 0 without ``PSLVERR``.

WRED and ECN
------------

Every unicast SOP decision and every multicast copy check evaluates the profile of its
queue q on U[q] and returns a verdict: nothing, *mark* (``ecn_ce`` on the frame's or
copy's egress beats) or *drop*.

Eight profiles p = 0 … 7, registers ``WRED_MIN[p]``, ``WRED_MAX[p]``, ``WRED_CTL[p]`` =
{``SLOPE`` (0 … 15), ``WRED_EN``, ``ECN_EN``}, shared by the queues: ``WRED_PROF[q]``
(unicast and multicast) selects the profile of queue q. Below, MIN, MAX, ``SLOPE``,
``WRED_EN`` and ``ECN_EN`` are those of q's profile. With R the compared LFSR value
(below), the queue is *hit* when

======================================  =========================================
U[q]                                    hit
======================================  =========================================
U < MIN                                 no
U ≥ MIN and U ≥ MAX                     yes
MIN ≤ U < MAX                           when R < (U − MIN) × 2^SLOPE (exact
                                        integers, no wrap; equal to
                                        MIN + ⌊R / 2^SLOPE⌋ < U)
======================================  =========================================

The rows are taken in order (so with MIN > MAX the queue is hit from MIN up). Between MIN
and MAX the hit probability is about (U − MIN) × 2^(SLOPE − 16).

===========  ===========  ==========================  ==========================  ============================
``ECN_EN``   ``WRED_EN``  lossy unicast, hit          lossless unicast, hit       multicast copy, hit
===========  ===========  ==========================  ==========================  ============================
0            0            nothing                     nothing                     nothing
1            any          mark                        mark                        mark
0            1            drop ``WRED`` (code 6)      mark (never dropped)        refused: ``CPY_DROP`` and
                                                                                  ``CPY_WRED``
===========  ===========  ==========================  ==========================  ============================

A queue that is not hit gives nothing. A frame is lossless when its TC is in ``LOSSLESS_TC``
at its SOP decision; a lossless frame is only ever marked.

* A frame gets at most one drop reason: ``WRED`` applies only when none of codes 1 … 5
  does (Admission and drop reasons). A mark on a frame dropped at SOP or EOP has no effect.
* A copy is refused by its U test (U[q] < alpha[q] × SHFREE) first; only a copy that passes
  it is refused by WRED. ``CPY_DROP`` counts every refused copy, ``CPY_WRED`` those refused
  by WRED. A refused copy is not enqueued (no copy node, no U).
* Reset: every profile is ``WRED_MIN = WRED_MAX = all ones``, ``WRED_CTL = 0``: nothing;
  every ``WRED_PROF[q]`` is 0.

Evaluation points
~~~~~~~~~~~~~~~~~

=====  ========================================  ==============================================
point  evaluations, in this order                U[q] used
=====  ========================================  ==============================================
0, 1   every unicast SOP decision of pipe 0, 1   U[q] of the frame's unicast queue as its SOP
       that passes the sideband check (not code  decision sees it (the U of the DT_LIMIT test,
       1 at SOP), whatever its fate: frames      Lags)
       dropped ``PORT_DISABLED``, ``WATCHDOG``,
       ``HEADROOM``, ``DT_LIMIT`` or at EOP
       count too
2, 3   every multicast copy that is neither      U[q] of the copy's multicast queue as its U
       suppressed nor refused by its copy-node   test sees it, saturated at
       or packet-entry test, in job order; the   2^(log2 NC + 1) − 1
       copy for the j-th set bit of the job's
       bitmap (j = 0, 1, … in port order,
       suppressed bits counted) is evaluated at
       point 2 when j is even, at point 3 when
       j is odd
=====  ========================================  ==============================================

Multicast frames and bad-sideband frames are not evaluated at SOP.

LFSR
~~~~

One 16-bit LFSR ``S[k]`` per point k, never 0. An evaluation at point k compares
``R = S[k]`` (unsigned, the value before the advance), then advances it once, in every
evaluation whatever the profile and the verdict:

``S ← {S[14:0], S[15] ^ S[13] ^ S[12] ^ S[10]}`` (x^16 + x^14 + x^13 + x^11 + 1, shift
toward the MSB, period 65,535).

* ``LFSR_SEED[k]`` reads S[k] as it stands two cycles after the read's setup phase
  (Register map, register windows): the R of the next evaluation at k after that cycle.
* A write loads ``S[k]`` with the written value (``PSTRB`` merges with the current S[k]);
  a result of 0 loads 0x0001. An evaluation in the write's access-phase cycle compares the
  old S[k] and its advance is lost: the written value is the R of the next evaluation.
* Reset: ``S[k] = 0xACE1 + k``.

Lags
~~~~

* A frame whose first beat is accepted in cycle t is evaluated in cycle t + 2 (the SOP
  decision's sample cycle). It uses the profile, the profile index and the seed of APB
  writes whose access phase is at or before cycle t + 1.
* A copy check sees writes whose access phase is before its cycle; the copy check's cycle
  is not seen at the ports, so tests change the profiles of multicast queues and seeds 2, 3
  only while no multicast job is being replicated.
* The verdict enters the SOP answer and the copy check where the DT_LIMIT and U tests do:
  no lag of the accounting contract changes.

Changes from ECN marking at ``ECN_TH``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ECN_TH[q]`` (0x100C + 0x10q) and ``QCFG[q]`` bit 5 (ECN enable) are removed: 0x100C +
0x10q is outside the map (``PSLVERR``), ``QCFG`` bit 5 reads 0 and is not stored. The old
setting "ECN enable, ``ECN_TH = th``" is ``WRED_MIN = WRED_MAX = th``, ``WRED_CTL = ECN_EN``
(0x20) in a profile that q selects: marked when U[q] ≥ th, as before.

Changes from a profile per queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The per-queue ``WRED_MIN[q]``, ``WRED_MAX[q]``, ``WRED_CTL[q]`` at 0x5000 + 0x10q are
replaced by eight profiles at 0x5000 + 0x10p and ``WRED_PROF[q]`` at 0x5800 + 4q. Queues
with equal settings share a profile; software with more than eight distinct settings
merges them. 0x5080 … 0x57FF and indices past the build's queues read 0 without
``PSLVERR`` (unit window).

PFC watchdog
------------

A timer per lossless queue (the queues of the lossless TCs, at most two a port) detects a
*storm*: the queue holds frames that a peer's pause keeps from leaving. A stormed queue
drops its arrivals and is drained; it returns to normal once the pause has been clear for
a while. Multicast queues never storm (a lossless TC
cannot be multicast).

Registers (``WD_*`` in the register map) are global: a storm is a fault of the peer, and the
detection and restore times are one network-wide policy, so one DETECT and one RESTORE serve
every queue and the timers compare against two values instead of per-queue registers.

Tick
~~~~

While ``WD_CTRL.ENABLE`` is set, a prescaler gives a *tick* every ``WD_TICK`` cycles
(0 acts as 1). With the enabling write's access phase in cycle ``w``, ticks fall on the
cycles ``w + 1 + k × WD_TICK``, k ≥ 1. Reset values: 42,500 cycles (100 µs at 425 MHz),
DETECT and RESTORE 2,000 ticks (200 ms).

Watch condition
~~~~~~~~~~~~~~~

``W(q, c)`` holds in cycle ``c`` when all of these hold in that cycle:

* ``ENABLE`` set and ``PORT_EN`` of q's port set;
* q holds a frame whose INFO is at its head: for a frame enqueued into an empty queue,
  from cycle z + 7 on, z the cycle its last ingress beat is accepted (enqueue at z + 6,
  head registered a cycle later);
* that head frame is lossless (its TC was in ``LOSSLESS_TC`` at its SOP);
* ``i_pfc_pause[port][tc]`` is high for q's port and the head frame's TC (the TC of the
  pause mask).

``R(q, c)``: ``i_pfc_pause[port][storm TC]`` is low, with the storm TC the head frame's TC
that entered the storm.

Entry and exit
~~~~~~~~~~~~~~

===========  ================================================================================
state        per tick τ (the tick sees ``W`` and ``R`` of cycle τ − 1)
===========  ================================================================================
normal       timer = 0 in any cycle after one without ``W``; at a tick with ``W``: timer + 1;
             when it reaches ``DETECT`` (0 acts as 1): enter storm, timer = 0
storm        timer = 0 in any cycle after one without ``R``; at a tick with ``R``: timer + 1;
             when it reaches ``RESTORE`` (0 acts as 1): exit to normal, timer = 0
===========  ================================================================================

The new state is seen from cycle τ + 1 (``E`` for an entry, ``X`` for an exit): by the SOP
decision, the drain, ``WD_STORM`` reads and the event counters. So with ``W`` holding from
cycle ``s`` on, ``E`` lies in ``[s + 2 + (DETECT − 1) × TICK, s + 1 + DETECT × TICK]``; with
``R`` holding from cycle ``s`` in storm, ``X`` lies in ``[s + 2 + (RESTORE − 1) × TICK, s + 1 +
RESTORE × TICK]``.

* ``WD_ENTRIES`` and ``WD_EXITS`` count every entry and exit (several queues may enter at
  one tick; each counts); a read whose setup phase is in ``E`` (``X``) or later
  returns the new count.
* ``IRQ_STATUS`` bit 8 (entry) or bit 9 (exit) is set in cycle ``E + 2`` (``X + 2``); with the
  bit enabled and ``o_irq`` low before, ``o_irq`` rises in ``E + 3`` (``X + 3``), so a model
  may time the storm from the pin.
* Pause toggling: one cycle without ``W`` restarts detection, one cycle with the storm TC's
  pause high restarts the restore. A peer that pauses again within each RESTORE keeps the
  queue in storm.
* Clearing ``ENABLE`` (access phase in cycle ``w``): from ``w + 2`` no queue is in storm and
  every timer is 0; those exits are not counted and raise no interrupt. A frame already
  taken by a drain context finishes its drain. ``WD_TICK``, ``WD_DETECT`` and ``WD_RESTORE``
  are written while ``ENABLE`` is clear; a write while it is set applies from the next tick
  and is not predicted.
* A ``LOSSLESS_TC`` or ``TC_QMAP`` write (access phase in cycle ``a``) that changes the
  queue of the first or the second lossless TC (in TC order) restarts the watchdog as
  clearing ``ENABLE`` does: from ``a + 2`` no queue is in storm and every timer is 0, not
  counted, no interrupt. Such a write is taken only with ``LL_USED`` and ``HR_USED`` at 0,
  so no stormed queue holds a lossless frame then.

In storm
~~~~~~~~

* **Drop at SOP.** A unicast frame whose first beat is accepted in cycle ``t`` and whose
  queue is in storm in cycle ``t + 2`` is dropped with ``WATCHDOG`` (code 3, after
  ``BAD_SIDEBAND`` and ``PORT_DISABLED``, before ``HEADROOM``), whatever its TC: it takes no
  cell and no charge.
* **Drain.** Every frame dequeued from the queue while it is in storm is drained: its
  frames queued at ``E`` and any frame enqueued during the storm (admitted by a SOP decision
  before ``E``). A frame taken for draining drains to its end even if the storm ends
  meanwhile; frames still queued at ``X`` are sent normally, under PFC again. The normal
  choice of the port never takes a stormed queue, and shapers do not apply to drains.
* **Drain reads.** Per pipe one drain context drains one frame at a time, taking the
  pipe's stormed nonempty queues round robin. Its reads take no credit, no ROB slot and
  no egress beat, and issue only in cycles in which the pipe grants no normal read, so the
  port's other queues and the pipe's other ports keep their rate, and a port whose MAC
  returns no credits is drained all the same. Each cell is freed when its read returns:
  about 6 cycles per cell when the pipe has spare cycles (480 cells in 2,970 cycles in
  ``wd_bringup_rate``, ``make test``), not predicted to the cycle.
* **Release and count.** When a drained frame's last cell is freed, its whole charge is
  released as for a frame sent (U, Umin and SHARED, or HEADROOM first then LOSSLESS; P of
  its ingress port and PG), so a PG in XOFF only because of a stormed queue leaves XOFF as
  the drain releases it; it is counted in ``DROP[12]`` (``DRAIN_WATCHDOG``) and in
  ``DROP_FRAMES`` of its ingress port, not in ``TX_FRAMES``. The release time is not
  predicted to the cycle: admission that depends on SHFREE or XOFF while a queue drains is
  not predicted exactly (as for a disabled port's drain).

Port disable and other events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A disabled port's queues never enter storm (``W`` needs ``PORT_EN``: they drain anyway).
* A queue in storm when its port is disabled stays in storm until ``R`` holds for RESTORE:
  arrivals drop with ``PORT_DISABLED`` (first in order), its frames drain as
  ``DRAIN_WATCHDOG``; after the exit the port's drain takes the rest (``DRAIN_DISABLED``).
* A frame being sent on the port when a queue of it enters storm is finished: it is not of
  the stormed queue (a paused queue is not served).
* A ``TC_QMAP`` change in storm that moves only lossy TCs: arrivals mapped to the queue
  drop; the exit still watches the storm TC. A change of a lossless TC's queue restarts
  the watchdog (Entry and exit).
* A queue cut (uncorrectable NEXT or INFO) empties the queue; its storm state is kept.

Registers
~~~~~~~~~

=====================  =====  ==============================================  ===========
address                type   fields                                          reset
=====================  =====  ==============================================  ===========
0x0400 WD_CTRL         RW     [0] ENABLE                                      0
0x0404 WD_TICK         RW     [15:0] cycles per tick                          42,500
0x0408 WD_DETECT       RW     [15:0] ticks to enter storm                     2,000
0x040C WD_RESTORE      RW     [15:0] ticks of clear pause to exit storm       2,000
0x0410 + 4k WD_STORM   RO     bit j: unicast queue 32k + j in storm,          0
                              k = 0 … 3 (queues past the build's read 0)
0x0420 WD_ENTRIES      RO     storm entries                                   0
0x0424 WD_EXITS        RO     storm exits (not those by clearing ENABLE)      0
=====================  =====  ==============================================  ===========

Statistics
----------

Every counter is 64 bits, counts up from 0 at reset and wraps; software may preload or
clear it (Writing). Watermarks clear on write.

Events
~~~~~~

=================  ================================  ==========================================
event              cycle                             counters (``len``: the frame's length)
=================  ================================  ==========================================
frame fate         the frame's last ingress beat     every frame: ``RX_FRAMES[src]`` +1,
                   (its EOP decision, or the last    ``RX_BYTES[src]`` +len. Kept unicast:
                   beat of a frame dropped at SOP)   ``Q_ENQ_FRAMES[q]`` +1, ``Q_ENQ_BYTES[q]``
                                                     +len, ``Q_ECN_FRAMES[q]`` +1 if marked.
                                                     Dropped (any reason, SOP or EOP):
                                                     ``DROP[reason]`` +1, ``DROP_FRAMES[src]``
                                                     +1, ``DROP_BYTES[src]`` +len; a unicast
                                                     frame not dropped ``BAD_SIDEBAND`` at SOP
                                                     also ``Q_DROP_FRAMES[q]`` +1,
                                                     ``Q_DROP_BYTES[q]`` +len
copy outcome       replication reaches the copy      copy enqueued: ``Q_ENQ_FRAMES[m]`` +1,
                   (its queue check)                 ``Q_ENQ_BYTES[m]`` +len,
                                                     ``Q_ECN_FRAMES[m]`` +1 if marked; refused
                                                     by its queue check or WRED: ``CPY_DROP`` +1,
                                                     ``Q_DROP_FRAMES[m]`` +1, ``Q_DROP_BYTES[m]``
                                                     +len; suppressed: ``SUP_SRC`` or
                                                     ``SUP_DIS`` +1 only
transmit           the frame's last egress beat      ``Q_TX_FRAMES[q]`` +1, ``Q_TX_BYTES[q]``
                   accepted (not a frame cut by a    +len, ``TX_FRAMES[port]`` +1,
                   disable)                          ``TX_BYTES[port]`` +len (unicast and copies)
drain              a drained frame's release (last   ``Q_DROP_FRAMES[q]`` +1,
                   cell freed; copy: last read)      ``Q_DROP_BYTES[q]`` +len (unicast and
                                                     copies); unicast also ``DROP[r]`` +1 (r:
                                                     12 watchdog, 13 disabled),
                                                     ``DROP_FRAMES[src]`` +1,
                                                     ``DROP_BYTES[src]`` +len
XOFF set           ``o_pfc_xoff[i][g]`` rises        ``XOFF_CNT[i][g]`` +1
pause received     ``i_pfc_pause[i][g]`` rises       ``PAUSE_CNT[i][g]`` +1
=================  ================================  ==========================================

* ``q`` is the frame's unicast queue (``port × QPP + TC_QMAP[tc]`` at its SOP decision),
  ``m`` the copy's multicast queue, ``src`` the frame's ``tuser.src``, ``port`` the egress
  port. A multicast frame's fate counts only ``RX_*``, ``DROP[reason]`` and ``DROP_*``; its
  queue counters count its copies.
* ``len`` = 128 × (beats − 1) + popcount(last ``tkeep``), saturated at 16,383 (giants). A
  frame ended early by an uncorrectable link word counts as transmitted with its length.
* ``Q_DROP`` of a unicast queue therefore counts frames never enqueued (SOP and EOP drops)
  and drained ones: ``Q_ENQ_FRAMES`` = ``Q_TX_FRAMES`` + drained + frames lost to a queue
  cut + frames queued.
* Lag: an event is in a counter read whose setup phase is 16 or more cycles after the
  event's cycle (``XOFF_CNT`` and ``PAUSE_CNT`` too). The other counters of the register
  map (``DROP[r]``, ``ECC_*``, ``DBL_*``, ``AUDIT_ERR``, ``SUP_*``, ``CPY_DROP``,
  ``CREDIT_OVF``, ``Q_CUT``) are 64 bits with the same lag.
* ``DBL_FREE``, ``DBL_ALLOC``: every refused free or allocation counts, two in one cycle
  count two. stf_fcm refuses a free three cycles after its handshake (the ownership
  bitmap is a RAM read the cycle after), which the lag above covers; ``ERR_CELL`` takes
  the first refused cell of that cycle. ``AUDIT_ERR``: once per new mismatch (Error
  containment).

Reading
~~~~~~~

* A 64-bit counter is a pair of words: low at +0, high at +4. A read of a low word
  (also through the 32-bit addresses at 0x3000 … 0x33FF) takes the whole 64-bit value at
  one cycle and latches its high word; a read of any high-word address returns the high
  word latched by the last low-word read (0 after reset). Read low, then high.
* Reads in 0x6000 … 0xFFFF and in 0x3000 … 0x33FF (counters and error logs) have 4 or
  more wait states (``PREADY`` low in at least the first 4 cycles of the access phase).
  A ``Q_CNT`` read may wait longer: after a previous ``Q_CNT`` access, until a cycle
  without an event on each event lane of the queue (unicast: the frame fates of both
  pipes and the transmits and drains of the queue's pipe; multicast: those transmits and
  drains). At line rate such cycles come every few cycles. Every other read and write has
  no wait state, except counter writes (Writing), ``LOSSLESS_TC`` and ``TC_QMAP``
  writes (one, Configuration rules) and the unit windows (Register map). Counter updates
  never wait for an access.
* The value read is the counter at one cycle between the setup phase and ``PREADY``.
* Counters clear in the cycles after reset, inside the free-list build; ``o_init_done``
  rises only when both are done, and reads before that return 0.

Writing
~~~~~~~

* Every 64-bit counter at 0x6000 … 0xA7FF (``Q_CNT``, ``P_CNT`` k < 6, ``DROP64``,
  ``ECC_*64``, the error counters at 0x9470 … 0x94F8, ``XOFF_CNT``, ``PAUSE_CNT``) takes a
  write. A write of the high word (+4) is held; a write of the low word sets the counter
  to {held word, ``PWDATA``} at one cycle and the held word returns to 0, so one low-word
  write of 0 clears a counter. Write high, then low. ``PSTRB`` is ignored; ``Q_CNT`` k = 7,
  ``P_CNT`` k = 6, 7 and the 0x3000 … 0x33FF aliases ignore writes.
* A low-word write waits as a read of that counter does (4 or more wait states). Events
  before the cycle it takes effect (between the setup phase and ``PREADY``) are
  overwritten; later ones count on top of the written value.

Watermarks and PG state
~~~~~~~~~~~~~~~~~~~~~~~

* ``PG_CELLS[i][g]``: P[i][g] and HR[i][g] as the accounting holds them (one cycle late).
* ``PG_HR_WM[i][g]``: the highest HR[i][g] since reset or since the last write to it; a
  write (any value) sets it to the current HR. Bit 31 is XOFF(i,g).
* ``QDEPTH_WM[q]``: the highest U[q] (as ``QDEPTH`` shows it) since reset or the last
  write to it; a write sets it to the current U[q].
* Watermarks sample the counters every cycle, one cycle late.

Statistics registers
~~~~~~~~~~~~~~~~~~~~

====================================  ====  =============================================
address                               type  content
====================================  ====  =============================================
0x6000 + 0x40q + 8k ``Q_CNT[q][k]``   RW    queue q (0 … NUM_QUEUES − 1), k: 0
                                            ``Q_ENQ_FRAMES``, 1 ``Q_ENQ_BYTES``, 2
                                            ``Q_TX_FRAMES``, 3 ``Q_TX_BYTES``, 4
                                            ``Q_DROP_FRAMES``, 5 ``Q_DROP_BYTES``, 6
                                            ``Q_ECN_FRAMES``, 7 reads 0
0x9000 + 0x40i + 8k ``P_CNT[i][k]``   RW    port i, k: 0 ``RX_FRAMES``, 1 ``RX_BYTES``, 2
                                            ``TX_FRAMES``, 3 ``TX_BYTES``, 4
                                            ``DROP_FRAMES``, 5 ``DROP_BYTES``, 6 and 7
                                            read 0
0x9400 + 8r ``DROP64[r]``             RW    ``DROP[r]``, r = 0 … 13
0x9480 + 8m ``ECC_CORR64[m]``         RW    ``ECC_CORR[m]``, m = 0 … 3
0x94A0 + 8m ``ECC_UNCORR64[m]``       RW    ``ECC_UNCORR[m]``
0x9470 ``CPY_WRED64``                 RW    ``CPY_WRED``
0x94C0 … 0x94F8                       RW    ``DBL_FREE``, ``DBL_ALLOC``, ``AUDIT_ERR``,
                                            ``SUP_SRC``, ``SUP_DIS``, ``CPY_DROP``,
                                            ``CREDIT_OVF``, ``Q_CUT`` (8 bytes each, in
                                            that order)
0x9800 + 0x40i + 4g ``PG_CELLS``      RO    [15:0] P[i][g], [31:16] HR[i][g]
0x9820 + 0x40i + 4g ``PG_HR_WM``      RW    [15:0] HR watermark, [31] XOFF(i,g) (RO);
                                            write clears
0x9C00 + 4q ``QDEPTH_WM[q]``          RW    [15:0] U[q] watermark; write clears
0xA000 + 0x80i + 8g ``XOFF_CNT``      RW    rises of ``o_pfc_xoff[i][g]``
0xA040 + 0x80i + 8g ``PAUSE_CNT``     RW    rises of ``i_pfc_pause[i][g]``
====================================  ====  =============================================

Other addresses in 0x6000 … 0xFFFF give ``PSLVERR``; writes to RO registers are ignored.
RW counters are written as Writing says.
The 0x3xxx counters read the low word of: ``RX_FRAMES[i]`` = ``P_CNT[i][0]``,
``TX_FRAMES[i]`` = ``P_CNT[i][2]``, ``DROP_FRAMES[i]`` = ``P_CNT[i][4]``, ``DROP[r]`` =
``DROP64[r]``, and so on; ``RX_FRAMES`` now counts at the last ingress beat.

Configuration rules
~~~~~~~~~~~~~~~~~~~

* ``LOSSLESS_TC``: at most ``QM_LL_SLOTS`` = 2 lossless TCs (the headroom, XOFF and
  watchdog slots of each port). A write that would leave more than two bits set (after the ``PSTRB`` merge)
  is refused (``PSLVERR``, old value kept), as is one that would map two lossless TCs to
  one queue (a lossless queue carries one TC).
  A write to ``LOSSLESS_TC`` or ``TC_QMAP`` that changes the queue of a lossless TC, or
  the lossless set, is refused while ``LL_USED`` or ``HR_USED`` is not 0, and while a
  lossless frame is on its way to them: with ``f`` the write's first access cycle, a
  frame of a lossless TC whose first beat was accepted in cycles ``f − 6`` … ``f − 1``
  (its first cell is in ``LL_USED``/``HR_USED`` 7 cycles after that beat). This holds
  when the skid FIFO is empty at the beat's arrival, as the lags do (Lags).
* ``LOSSLESS_TC`` and ``TC_QMAP`` writes have one wait state: the rule is taken, and the
  write done, in the first access cycle ``f``; ``PREADY`` and ``PSLVERR`` come in
  ``f + 1``. Frames whose first beat is accepted in ``f`` or later use the new value.
* ``PORT_EN``: any write, at any time; SOP decisions and replication see it as Egress
  says (a copy already past its pair's selection keeps its fate).
* ``TC_MCQMAP``: seen by replication from the pair selected at w + 1, w the write's access
  phase, as ``PORT_EN`` is.
* ``MIN_RSV``: ``QMIN[q]`` resets to 0 for a unicast queue that the reset ``TC_QMAP`` feeds
  only from TCs of the reset ``LOSSLESS_TC`` (their cells never use MIN), 8 for the others.

Error containment
-----------------

=========================================  ==================================================
event                                      what is seen
=========================================  ==================================================
error flag, runt, giant, malformed         frame dropped with its reason and counted; its
sideband or tkeep                          cells are freed; its tallies released at EOP
SECDED single-bit error, any memory        corrected, ``ECC_CORR[m]`` counted, first
                                           address logged, IRQ bit 0
uncorrectable cell link word               the frame ends at that cell with ``tuser.err``
                                           on its last beat; its accounting is released;
                                           the rest of its chain leaks (audit); IRQ bit 1
uncorrectable NEXT or INFO word            the queue is cut: its frames and copies are
                                           lost, its accounting released exactly (U,
                                           SHARED, and each frame's P and HR, so XOFF
                                           clears); a unicast frame's cells leak (audit,
                                           LEAKED); a copy completes as if sent, so its
                                           packet completes with its last copy and its
                                           cells are reclaimed; ``Q_CUT`` counted; IRQ
                                           bit 6. The cut releases its frames one at a
                                           time (Releases); a queue that breaks
                                           meanwhile is cut after it, and frames it
                                           takes until then are lost with it. A second
                                           uncorrectable word met by the cut counts in
                                           ``ECC_UNCORR`` and ends it: the frames and
                                           copies from there to the head stay
                                           unreleased (their P and HR may hold XOFF
                                           until reset)
uncorrectable free-list word               that cell is lost (leak), counted, IRQ bit 1
``ECC_UNCORR[m]``, ``ECC_CORR[m]``         one count per read that detects the error, not
                                           per word: a bad link word read by two copies and
                                           by the reclaim walk counts 3
any leak above                             its cells are added to ``LEAKED`` when found:
                                           a cut unicast queue's cells, a frame's unread
                                           cells after a bad link word, a multicast
                                           packet's cells not yet reclaimed, a discarded
                                           free cell
double free or double allocation           refused, counted, cell logged, IRQ bits 2/3
credit overflow                            saturated, counted, IRQ bit 5
audit mismatch: free + held + LEAKED ≠     counted once per new mismatch, IRQ bit 4; a
cells                                      leak that LEAKED counts is not a mismatch
=========================================  ==================================================

Reset and initialization
------------------------

* ``i_rst_n`` low for at least one cycle resets all control state. RAM contents are not
  reset.
* After reset the free lists are built, one cell per bank per cycle (``NC / NB`` cycles),
  then ``o_init_done`` rises and ``o_ig_tready`` may rise. Registers are accessible from
  the first cycle after reset.
* Counters and status registers read 0 after reset. The counter RAMs are cleared one row
  a cycle (at most 128 cycles), inside the free-list build; ``o_init_done`` waits for both.
  A counter write held (high word) is dropped by a reset.

Register map
------------

APB4, 32-bit data, byte addresses (``PADDR[1:0]`` ignored), ``PSTRB`` honoured on RW
registers. Pool, threshold and depth fields are ``log2(NC) + 1`` bits wide in each build;
bits above read 0 and are not stored, as are ``TC_QMAP`` bits above ``log2(QPP)``. Alpha
values below −6 act as −6, above 3 as 3. ``DROP[r]`` exists for r = 0 … 13. ``PREADY``
is high in the first cycle of the access phase, except for statistics reads and counter
writes (4 or more wait states, Statistics, Reading), ``LOSSLESS_TC`` and ``TC_QMAP``
writes (one, Configuration rules) and the registers of the unit windows (below): a master
waits on ``PREADY``, not a fixed count.
``PSLVERR`` is set for an address outside the map and for a refused write (Statistics,
configuration rules). The counters at 0x3000 … 0x33FF are the low words of 64-bit
counters (Statistics). ``W1C``: write 1 to clear.

=======================  =====  ======================================  =============
address                  type   fields                                  reset
=======================  =====  ======================================  =============
0x0000 ID                RO     [31:8] 0x53544D ("STM"), [7:4] major,   0x5354_4D01
                                [3:0] minor version (0.1)
0x0004 BUILD             RO     [3:0] log2 PPP, [7:4] QPP, [11:8] NB,   per build
                                [16:12] log2 NC, [19:17] pipes
0x0008 CTRL              RW     [1:0] IG_EN per pipe                    0x3
0x000C STATUS            RO     [0] init done                           0
0x0010 IRQ_STATUS        W1C    [0] ECC corrected, [1] ECC              0
                                uncorrectable, [2] double free, [3]
                                double allocation, [4] audit, [5]
                                credit overflow, [6] queue cut, [7]
                                injection done, [8] storm entry, [9]
                                storm exit (PFC watchdog)
0x0014 IRQ_ENABLE        RW     same bits; ``o_irq`` = any enabled      0
                                status bit. ``o_irq`` is registered:
                                it follows ``IRQ_STATUS`` one cycle
                                later, and an ``IRQ_ENABLE`` or
                                ``IRQ_STATUS`` write with access phase
                                a from a + 2
0x0018 PORT_EN           RW     [NPORT-1:0]                             all ones
0x001C LOSSLESS_TC       RW     [7:0], at most two bits (Statistics)    0x18
0x0020 TC_QMAP           RW     [3k+2:3k] queue of TC k (low QPP bits)  see defaults
0x0024 TC_MCQMAP         RW     [7:0] multicast queue of TC k           0xF0
0x0028 ALPHA_MC          RW     [3:0] signed log2 alpha, −6 … 3         0
0x002C HR_LIMIT          RW     [8:0]                                   193
0x0030 LL_POOL           RW     [log2(NC):0]                            see defaults
0x0034 HR_POOL           RW     [log2(NC):0]                            see defaults
0x0038 LL_FLOOR          RW     [log2(NC):0]                            see defaults
0x0040 + 4g XOFF_TH[g]   RW     [log2(NC):0], g = 0 … 7                 see defaults
0x0060 + 4g XON_TH[g]    RW     [log2(NC):0]                            see defaults
0x0080 SHFREE            RO     [log2(NC):0]                            —
0x0084 SHARED_USED       RO     [log2(NC):0]                            0
0x0088 LL_USED           RO     [log2(NC):0]                            0
0x008C HR_USED           RO     [log2(NC):0]                            0
0x0090 MC_USED           RO     [log2(NC):0]                            0
0x0094 FREE_CELLS        RO     [15:0] cells on the free lists          0 until init
0x0098 LEAKED            RO     [15:0] LEAKED (accounting section)      0
0x009C RECLAIM           RO     [15:0] RECLAIM, [31:16] its highest     0
                                value since reset
0x00A0 INJ_CTRL          RW     [2:0] memory (0 link, 1 NEXT, 2 INFO,   0
                                3 free list), [15:8] bit mask of code
                                word bits 0 … 7, [31] arm (reads 0;
                                flips the mask in the next write)
0x00B0 + 4k              RW     [15:0] LFSR state of point k = 0 … 3    0xACE1 + k
LFSR_SEED[k]                    (stf_cng window, WRED and ECN)
0x0100 + 0x40p + 4s      RW     [PPORT_W-1:0] port of slot s, pipe p    s mod PPP
CAL[p][s]
0x0200 + 4i              RW     [7:0] credits of port i                 8
CREDIT_INIT[i]
0x0400 … 0x0424 WD_*     —      PFC watchdog (PFC watchdog, Registers)  —
0x1000 + 0x10q QCFG[q]   RW     [3:0] signed log2 alpha, [4] SP         0
0x1004 + 0x10q QMIN[q]   RW     [log2(NC):0] (unicast queues;          see defaults
                                multicast read 0, writes ignored)
0x1008 + 0x10q           RW     [15:0] bytes                            9,216
QUANTUM[q]
0x2000 + 4q QDEPTH[q]    RO     [log2(NC):0] U[q]                       0
0x3000 + 0x10i           RO     frames from port i (admitted or         0
RX_FRAMES[i]                    dropped), at their last beat
0x3004 + 0x10i           RO     frames whose last beat left port i      0
TX_FRAMES[i]
0x3008 + 0x10i           RO     frames from port i dropped              0
DROP_FRAMES[i]
0x3200 + 4r DROP[r]      RO     frames dropped with reason code r       0
0x3300 + 8m ECC_CORR[m]  RO     corrected errors, memory m 0 … 3        0
0x3304 + 8m              RO     uncorrectable errors                    0
ECC_UNCORR[m]
0x3320 + 4m ECC_ADDR[m]  RO     [30:0] first error word, [31] valid     0
0x3340 DBL_FREE          RO     refused frees                           0
0x3344 DBL_ALLOC         RO     refused allocations                     0
0x3348 ERR_CELL          RO     [15:0] first refused cell, [31] valid   0
0x334C AUDIT_ERR         RO     audit mismatches                        0
0x3350 SUP_SRC           RO     copies suppressed to the source port    0
0x3354 SUP_DIS           RO     copies suppressed to a disabled port    0
0x3358 CPY_DROP          RO     copies refused by their queue check     0
0x335C CREDIT_OVF        RO     excess credit returns                   0
0x3360 Q_CUT             RO     queue cuts                              0
0x3364 CPY_WRED          RO     copies refused by WRED (also in         0
                                ``CPY_DROP``)
0x5000 + 0x10p           RW     [log2(NC):0] cells, profile p = 0 … 7   all ones
WRED_MIN[p]                     (stf_cng window)
0x5004 + 0x10p           RW     [log2(NC):0] cells, profile p           all ones
WRED_MAX[p]
0x5008 + 0x10p           RW     [3:0] SLOPE, [4] WRED_EN, [5] ECN_EN    0
WRED_CTL[p]                     of profile p (stf_cng window)
0x5800 + 4q              RW     [2:0] WRED profile of queue q           0
WRED_PROF[q]                    (stf_cng window)
0x4000 + 0x10q           RW     [21:0] RATE of queue q, 0 unlimited     0
SHP_RATE[q]
0x4004 + 0x10q           RW     [17:0] BURST of queue q, bytes          16,384
SHP_BURST[q]
0x4008 + 0x10q           RO     [31:0] ⌊T⌋, signed bytes                16,384
SHP_TOKENS[q]
0x4C00 + 0x10g           RW     [21:0] RATE of port g, 0 unlimited      0
SHP_PRATE[g]
0x4C04 + 0x10g           RW     [17:0] BURST of port g, bytes           16,384
SHP_PBURST[g]
0x4C08 + 0x10g           RO     [31:0] ⌊T⌋, signed bytes                16,384
SHP_PTOKENS[g]
0x4F00 SHP_OVERHEAD      RW     [7:0] bytes per frame, both pipes       20
=======================  =====  ======================================  =============

Register windows. Some units keep their own registers; ``stf_csr`` forwards an access in
these windows to the unit and returns its answer. In the windows of ``stf_cng`` and
``stf_sch`` an address that the unit does not map reads 0 without ``PSLVERR``, and no access
sets ``PSLVERR``. With the setup phase in cycle s:

=======  ==================================================================
access   timing
=======  ==================================================================
write    one wait state: ``PREADY`` in s + 2, the write applied at the end
         of s + 2 (the access phase w of the lags that writes state)
read     three wait states: ``PREADY`` in s + 4, the value the register
         holds in s + 2
=======  ==================================================================

===================  ==========  ====================================================
window               unit        registers
===================  ==========  ====================================================
0x00B0 … 0x00BC      stf_cng     WRED LFSR seeds (WRED and ECN)
0x0400 … 0x04FF      stf_cng     PFC watchdog (PFC watchdog)
0x4000 … 0x4FFF      stf_sch     shapers, queues and ports (Shapers)
0x5000 … 0x5FFF      stf_cng     WRED and ECN profiles, profile per queue (WRED and ECN)
0x6000 … 0xFFFF      stf_csr     statistics (Statistics)
===================  ==========  ====================================================
