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

===============  ======================================  ===========================
queue            index                                   fed by
===============  ======================================  ===========================
unicast          ``port × QPP + TC_QMAP[tc]``            unicast frames
multicast        ``NPORT × QPP + port × 2 + TC_MCQMAP[tc]``  multicast copies
===============  ======================================  ===========================

A TC is *lossless* when its bit is set in ``LOSSLESS_TC``; its priority group (PG) is the
TC itself.

Ports
-----

All signals are synchronous to ``i_clk`` (425 MHz), sampled on its rising edge. Arrays
are packed, index 0 in the low bits. Reset values apply while ``i_rst_n`` is low and in
the first cycle after.

=====================  ===  ==========================  =========  =====================
port                   dir  width                       reset      notes
=====================  ===  ==========================  =========  =====================
``i_clk``              in   1                                      the only clock
``i_rst_n``            in   1                                      synchronous, active low
``i_ig_tvalid``        in   NP                                     ingress, per pipe
``o_ig_tready``        out  NP                          0          low until init done
``i_ig_tdata``         in   NP × 1024
``i_ig_tkeep``         in   NP × 128
``i_ig_tlast``         in   NP
``i_ig_tuser``         in   NP × (1 + NPORT + 3 + PORT_W)          see below
``o_eg_tvalid``        out  NP                          0          egress, per pipe
``i_eg_tready``        in   NP
``o_eg_tdata``         out  NP × 1024
``o_eg_tkeep``         out  NP × 128
``o_eg_tlast``         out  NP
``o_eg_tdest``         out  NP × PPORT_W                           port within the pipe
``o_eg_tuser``         out  NP × (1 + 1 + 3 + PORT_W)              see below
``i_eg_credit``        in   NPORT                                  one cell credit a pulse
``o_pfc_xoff``         out  NPORT × 8                   0          XOFF request per TC
``i_pfc_pause``        in   NPORT × 8                              received pause state
``i_psel`` …           in                                          APB4, 16-bit address
``o_prdata``           out  32                          0
``o_pready``           out  1                           0
``o_pslverr``          out  1                           0
``o_init_done``        out  1                           0          free lists built
``o_irq``              out  1                           0          level, see IRQ_STATUS
=====================  ===  ==========================  =========  =====================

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
  block's internal limits need it (skid FIFO or rollback ring near full, queue manager
  write queues near full).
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
* ``tvalid`` does not wait for ``tready``; payload and sideband are held while ``tvalid``
  and not ``tready``.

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
  pipe's ``tready`` is high and the port holds a credit (derivation below).

Latency
~~~~~~~

On an idle block the first egress beat of a frame is valid within 40 cycles of its last
ingress beat being accepted (target). Budget: ingress 5, queue 2, scheduler 4, read loop 6,
ROB and egress register 2: 19 uncontended; calendar wait ≤ 8 and ROB order ≤ 6 when the
pipe's other ports are loaded: 33.

Pause bound derivation: pause into the choice 3, dequeue to job 1, calendar 2 × PPP = 16,
bank queue wait 6, read loop 6, ROB behind older reads 15, egress register 2: 49, stated as
50.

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
3     ``WATCHDOG``            SOP    lossless queue in storm (not yet built)
4     ``HEADROOM``            SOP    lossless, PG in XOFF, and HR[i][g] ≥ HR_LIMIT or
                                     HR_USED ≥ HR_POOL
5     ``DT_LIMIT``            SOP    lossy unicast: Umin[q] ≥ QMIN[q] and
                                     U[q] − Umin[q] ≥ alpha[q] × SHFREE; multicast:
                                     MC_USED ≥ alpha_mc × SHFREE
6     ``WRED``                SOP    WRED drop verdict (not yet built)
1     ``BAD_SIDEBAND``        EOP    malformed tkeep on any beat
5     ``DT_LIMIT``            EOP    admitted only by its MIN and reached SHARED
                                     (Buckets); storing stopped after that cell
7     ``NO_CELL``             EOP    no cell could be allocated for a beat
8     ``MC_FULL``             EOP    multicast job FIFO or packet table full
9     ``GIANT``               EOP    length > 9,216
10    ``RUNT``                EOP    length < 64
11    ``ERROR``               EOP    ``err`` on the last beat
12    ``DRAIN_WATCHDOG``      —      frame drained by the watchdog (not yet built)
13    ``DRAIN_DISABLED``      —      unicast frame drained from a disabled port, or cut
                                     by the disable while being sent (not in
                                     ``TX_FRAMES``); counted when its last cell is freed
====  ======================  =====  ==================================================

SOP reasons are checked in code order 1 … 6; EOP reasons in the order of the table. A
frame dropped at SOP takes no cell. A frame dropped at EOP is rolled back: its cells are
freed and its tallies released.

Multicast copy outcomes are not frame drops: a copy to the source port or to a disabled
port is suppressed (``SUP_SRC``, ``SUP_DIS``); a copy whose queue check fails is dropped
(``CPY_DROP``). Per copy, the queue check is: C[q] < alpha[q] × free copy nodes, C[q] <
alpha[q] × free packet entries, and U[q] < alpha[q] × SHFREE, with C[q] the copies queued
in q (a copy holds its node until its last egress beat; a packet holds its entry from
replication until its release).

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
or cut by it)           (copy: last read)    is not released by its last sent beat
======================  ===================  ============================================

Lags
~~~~

All lags are in cycles. Let ``t`` be the cycle the frame's first beat is accepted. Its SOP
decision sees:

* U, Umin, P, HR, LL_USED, HR_USED, MC_USED and XOFF: every charge of a beat accepted at
  or before ``t − 4``; every egress release whose last beat was accepted at or before
  ``t``; every EOP rollback of a frame whose last beat was accepted at or before ``t − 5``.
* SHFREE: the same events two cycles older (``t − 6``, ``t − 2``, ``t − 7``).
* A multicast packet completes when its last copy does and its replication has ended. A
  sent copy completes at its last egress beat; a packet's release applies 5 cycles after
  the release of that copy's U[q] (so the SOP decision at ``t`` sees packets whose last
  copy's last beat was accepted at or before ``t − 5``; SHFREE ``t − 7``). A packet with no
  copy enqueued (all suppressed or refused) completes when replication of its job ends;
  with no other multicast job waiting, the SOP decision at ``t`` sees its release when
  its last ingress beat was accepted at or before ``t − MC_NOCOPY_LAG``, with
  ``MC_NOCOPY_LAG = 11 + ⌈n/2⌉`` for a bitmap of n ports (12 for two, 19 for sixteen);
  behind other jobs it is later. Replication takes a job's bitmap two ports a cycle
  in port order; each copy's check uses U[q] and SHFREE as replication reaches it.
* Replication (proposed figures, to be confirmed): with ``z`` the cycle a multicast
  frame's last beat is accepted, an idle replicator checks the job's first two bitmap
  ports at ``c = z + 9`` and the next two each cycle after; a job waits for the one ahead,
  starting the cycle after its last pair. A copy check at ``c`` sees U[q] with every egress
  release whose last beat was accepted at or before ``c − 1`` and every copy charged by a
  check at or before ``c − 2`` (not the job just ahead's copy of the cycle before); SHFREE
  as an SOP decision at ``t = c − 1`` sees it; C[q] and the free copy nodes with every copy
  checked before it and every copy whose last beat was accepted at or before ``c − 1``.
  A packet completed by the end of its replication (no copy enqueued, or its copies done
  while replication stalled) is seen released by the SOP decision at ``t`` when its last
  pair was checked at or before ``t − 3`` (with ``c = z + 9`` this is MC_NOCOPY_LAG).
  ``MC_FULL`` (job FIFO) when 8 jobs wait for the replicator at the frame's last beat
  plus one cycle, not counting the job being replicated.
* The reclaim walker frees a released packet's cells afterwards (RECLAIM above).
* A drained copy completes when its last drain read is back (its release then leaves in
  the first cycle without an egress release), which the ports do not show:
  admission that depends on SHFREE while a port is draining multicast copies is not
  predicted exactly.

A beat's charge happens 5 cycles after it is accepted; its bucket uses the counters as
they stand at the start of that cycle (including the same frame's earlier cells, and pipe
0's charge of the same cycle for pipe 1), not releases of the same cycle. A lossless
frame's bucket is fixed by the XOFF state its SOP decision sees.
These lags hold when the skid FIFO is empty at the beat's arrival, which is the case
whenever ``tready`` has been high.

* Releases of one cycle to one lossless PG together take min(HR, their cells) from
  HEADROOM as HR stood at the start of that cycle; a HEADROOM cell charged in the same
  cycle stays in HR.
* A QMIN write: a lowered QMIN applies at once to the MIN bucket and the SOP test; a
  raised one, and MIN_RSV for either change, 3 cycles after the register write takes
  effect (one more per further queue changed at once). Tests that check SHFREE exactly
  leave QMIN at its value from reset.

Reset defaults
~~~~~~~~~~~~~~

==============  =================================  =========  =========  =========  =========
register        formula                            default    reduced    mixed_a    mixed_b
==============  =================================  =========  =========  =========  =========
LL_POOL         NC / 8                             2,048      512        512        1,024
HR_POOL         min(NPORT × 2 × 193, 2 × NC / 5)   6,176      1,638      1,638      3,088
XOFF_TH[g]      LL_POOL / 16                       128        32         32         64
XON_TH[g]       XOFF_TH / 2                        64         16         16         32
LL_FLOOR        LL_POOL / 8                        256        64         64         128
HR_LIMIT        193                                193        193        193        193
QMIN[q]         8                                  8          8          8          8
alpha, alpha_mc 2^0                                1          1          1          1
LOSSLESS_TC     TC 3 and 4                         0x18       0x18       0x18       0x18
TC_QMAP[tc]     tc × QPP / 8                       tc         tc/2       tc/2       tc
TC_MCQMAP[tc]   tc ≥ 4                             0xF0       0xF0       0xF0       0xF0
CREDIT_INIT     8                                  8          8          8          8
QUANTUM[q]      9,216 bytes                        9,216      9,216      9,216      9,216
SP[q]           0 (all DWRR)                       0          0          0          0
CAL[p][s]       s mod PPP                          …          …          …          …
==============  =================================  =========  =========  =========  =========

SHFREE from reset (MIN_RSV = unicast queues × 8): default 16,384 − 2,048 − 6,176 − 1,024 −
828 = 6,308; reduced 4,096 − 512 − 1,638 − 256 − 444 = 1,246; mixed_a 4,096 − 512 − 1,638 −
512 − 444 = 990; mixed_b 8,192 − 1,024 − 3,088 − 512 − 572 = 2,996. The small builds oversubscribe the
headroom pool: they guarantee 193 cells of headroom to as many PGs at once as HR_POOL / 193.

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

Not yet built: every queue and port is unshaped.

WRED and ECN
------------

Not yet built beyond ECN marking at ``ECN_TH``; no WRED drop verdict.

PFC watchdog
------------

Not yet built.

Statistics
----------

Not yet built beyond the 32-bit counters of the register map.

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
uncorrectable NEXT or INFO word            the queue is cut: its frames are lost, its
                                           accounting released exactly (P and HR of a
                                           lossless queue per ingress port, so XOFF
                                           clears); its cells leak (audit, LEAKED);
                                           ``Q_CUT`` counted; IRQ bit 6
uncorrectable free-list word               that cell is lost (leak), counted, IRQ bit 1
any leak above                             its cells are added to ``LEAKED`` when found:
                                           a cut queue's cells, a frame's unread cells
                                           after a bad link word, a multicast packet's
                                           cells not yet reclaimed, a discarded free
                                           cell
double free or double allocation           refused, counted, cell logged, IRQ bits 2/3
credit overflow                            saturated, counted, IRQ bit 5
audit mismatch                             counted, IRQ bit 4
=========================================  ==================================================

Reset and initialization
------------------------

* ``i_rst_n`` low for at least one cycle resets all control state. RAM contents are not
  reset.
* After reset the free lists are built, one cell per bank per cycle (``NC / NB`` cycles),
  then ``o_init_done`` rises and ``o_ig_tready`` may rise. Registers are accessible from
  the first cycle after reset.
* Counters and status registers read 0 after reset.

Register map
------------

APB4, 32-bit data, byte addresses (``PADDR[1:0]`` ignored), ``PSTRB`` honoured on RW
registers. Pool, threshold and depth fields are ``log2(NC) + 1`` bits wide in each build;
bits above read 0 and are not stored, as are ``TC_QMAP`` bits above ``log2(QPP)``. Alpha
values below −6 act as −6. ``DROP[r]`` exists for r = 0 … 13. ``PREADY`` is high in the access phase of every transfer (no wait states).
``PSLVERR`` is set for an address outside the map. Counters are 32 bits, wrap, and clear
only at reset. ``W1C``: write 1 to clear.

=======================  =====  ======================================  =============
address                  type   fields                                  reset
=======================  =====  ======================================  =============
0x0000 ID                RO     0x5354_4D01                             0x5354_4D01
0x0004 BUILD             RO     [3:0] log2 PPP, [7:4] QPP, [11:8] NB,   per build
                                [16:12] log2 NC, [19:17] pipes
0x0008 CTRL              RW     [1:0] IG_EN per pipe                    0x3
0x000C STATUS            RO     [0] init done                           0
0x0010 IRQ_STATUS        W1C    [0] ECC corrected, [1] ECC              0
                                uncorrectable, [2] double free, [3]
                                double allocation, [4] audit, [5]
                                credit overflow, [6] queue cut, [7]
                                injection done
0x0014 IRQ_ENABLE        RW     same bits; ``o_irq`` = any enabled      0
                                status bit
0x0018 PORT_EN           RW     [NPORT-1:0]                             all ones
0x001C LOSSLESS_TC       RW     [7:0]                                   0x18
0x0020 TC_QMAP           RW     [3k+2:3k] queue of TC k (low QPP bits)  see defaults
0x0024 TC_MCQMAP         RW     [7:0] multicast queue of TC k           0xF0
0x0028 ALPHA_MC          RW     [3:0] signed log2 alpha, −6 … 3         0
0x002C HR_LIMIT          RW     [8:0]                                   193
0x0030 LL_POOL           RW     [15:0]                                  see defaults
0x0034 HR_POOL           RW     [15:0]                                  see defaults
0x0038 LL_FLOOR          RW     [15:0]                                  see defaults
0x0040 + 4g XOFF_TH[g]   RW     [15:0], g = 0 … 7                       see defaults
0x0060 + 4g XON_TH[g]    RW     [15:0]                                  see defaults
0x0080 SHFREE            RO     [15:0]                                  —
0x0084 SHARED_USED       RO     [15:0]                                  0
0x0088 LL_USED           RO     [15:0]                                  0
0x008C HR_USED           RO     [15:0]                                  0
0x0090 MC_USED           RO     [15:0]                                  0
0x0094 FREE_CELLS        RO     [15:0] cells on the free lists          0 until init
0x0098 LEAKED            RO     [15:0] LEAKED (accounting section)      0
0x009C RECLAIM           RO     [15:0] RECLAIM, [31:16] its highest     0
                                value since reset
0x00A0 INJ_CTRL          RW     [2:0] memory (0 link, 1 NEXT, 2 INFO,   0
                                3 free list), [15:8] bit mask of code
                                word bits 0 … 7, [31] arm (reads 0;
                                flips the mask in the next write)
0x0100 + 0x40p + 4s      RW     [PPORT_W-1:0] port of slot s, pipe p    s mod PPP
CAL[p][s]
0x0200 + 4i              RW     [7:0] credits of port i                 8
CREDIT_INIT[i]
0x1000 + 0x10q QCFG[q]   RW     [3:0] signed log2 alpha, [4] SP, [5]    0
                                ECN enable
0x1004 + 0x10q QMIN[q]   RW     [15:0] (unicast queues; multicast read  8 / 0
                                0, writes ignored)
0x1008 + 0x10q           RW     [15:0] bytes                            9,216
QUANTUM[q]
0x100C + 0x10q ECN_TH[q] RW     [15:0] cells; mark when U[q] ≥ ECN_TH   all ones
0x2000 + 4q QDEPTH[q]    RO     [15:0] U[q]                             0
0x3000 + 0x10i           RO     frames whose first beat was taken from  0
RX_FRAMES[i]                    port i (admitted or dropped)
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
=======================  =====  ======================================  =============

Register windows. Some units keep their own registers; ``stf_csr`` forwards an access in
these windows to the unit and returns its answer with the same timing as its own registers.
In the windows of ``stf_cng`` and ``stf_sch`` an address that the unit does not map reads
0 without ``PSLVERR``.

===================  ==========  ====================================================
window               unit        registers
===================  ==========  ====================================================
0x00B0 … 0x00BC      stf_cng     WRED LFSR seeds (WRED and ECN)
0x0400 … 0x04FF      stf_cng     PFC watchdog (PFC watchdog)
0x4000 … 0x4FFF      stf_sch     shapers, queues and ports (Shapers)
0x5000 … 0x5FFF      stf_cng     WRED and ECN profiles per queue (WRED and ECN)
0x6000 … 0xFFFF      stf_csr     statistics (Statistics)
===================  ==========  ====================================================
