// Stonefish-TM shared package: build parameters, derived widths, and the records
// passed between units. The build is selected by the file list's +define+ lines.

`ifndef STF_PORTS_PER_PIPE
`define STF_PORTS_PER_PIPE 8
`endif
`ifndef STF_NUM_CELLS
`define STF_NUM_CELLS 16384
`endif
`ifndef STF_QUEUES_PER_PORT
`define STF_QUEUES_PER_PORT 8
`endif
`ifndef STF_NUM_BANKS
`define STF_NUM_BANKS 8
`endif

package stf_pkg;

  // ---------------------------------------------------------------------------
  // Build parameters
  // ---------------------------------------------------------------------------
  localparam int NUM_PIPES = 2;
  localparam int PORTS_PER_PIPE = `STF_PORTS_PER_PIPE;
  localparam int NUM_PORTS = NUM_PIPES * PORTS_PER_PIPE;
  localparam int QUEUES_PER_PORT = `STF_QUEUES_PER_PORT;
  localparam int MC_QUEUES_PER_PORT = 2;
  localparam int NUM_CELLS = `STF_NUM_CELLS;
  localparam int NUM_BANKS = `STF_NUM_BANKS;
  localparam int MC_NODES = NUM_CELLS / 4;
  localparam int MC_PKTS = 1024;
  localparam int NUM_TC = 8;

  localparam int NUM_UC_QUEUES = NUM_PORTS * QUEUES_PER_PORT;
  localparam int NUM_MC_QUEUES = NUM_PORTS * MC_QUEUES_PER_PORT;
  localparam int NUM_QUEUES = NUM_UC_QUEUES + NUM_MC_QUEUES;
  localparam int QUEUES_PER_PORT_ALL = QUEUES_PER_PORT + MC_QUEUES_PER_PORT;
  localparam int ROWS_PER_BANK = NUM_CELLS / NUM_BANKS;
  localparam int NUM_NODES = NUM_CELLS + MC_NODES;

  // ---------------------------------------------------------------------------
  // Frame and cell geometry
  // ---------------------------------------------------------------------------
  localparam int DATA_W = 1024;
  localparam int KEEP_W = DATA_W / 8;
  localparam int CELL_BYTES = KEEP_W;
  localparam int MIN_FRAME_BYTES = 64;
  localparam int MAX_FRAME_BYTES = 9216;
  localparam int MAX_FRAME_CELLS = MAX_FRAME_BYTES / CELL_BYTES;  // 72: storing stops here

  // ---------------------------------------------------------------------------
  // Pipeline constants (interface specification, "Accounting contract")
  // ---------------------------------------------------------------------------
  localparam int ADM_WAIT = 4;          // A: SOP request to decision at stf_ing
  localparam int SHFREE_LAG = 2;        // SHFREE register lag behind the counters
  localparam int RING_DEPTH = 128;      // stf_ing rollback ring entries
  localparam int ROB_SLOTS = 16;        // stf_rd reorder buffer per pipe
  localparam int RQ_DEPTH = 4;          // stf_buf read queue per bank (both pipes)
  localparam int RQ_PER_PIPE = RQ_DEPTH / NUM_PIPES;  // queue entries each pipe may hold
  localparam int LINK_RD_LAT = 2;       // schedule to corrected link (stf_buf op reg, RAM)
  localparam int NODE_RD_LAT = 2;       // node RAM op to corrected word (stf_lnk)
  localparam int NODE_BANKS = 8;        // NEXT and INFO banks, by node id low bits
  localparam int RECLAIM_CTX = 16;      // stf_mcr reclaim walker contexts
  localparam int HR_LIMIT_CELLS = 193;  // headroom per lossless port and class
  localparam int CAL_SLOTS = 2 * PORTS_PER_PIPE;

  // Cells of released multicast packets not yet freed by the reclaim walker that SKID
  // holds; SHFREE takes any backlog past it
  localparam int RECLAIM_ALLOW = NUM_CELLS / 32;
  localparam int MC_REL_LANES = NUM_PIPES + 1;  // packet releases a cycle: replication, rd x2

  // SKID = 2 x (72 + A + lag) + 4 pre-allocated + 2 x 78 rollback ring cells
  //        + the reclaim allowance
  localparam int SKID_CELLS = 2 * (MAX_FRAME_CELLS + ADM_WAIT + SHFREE_LAG) + 4 + 2 * 78 +
      RECLAIM_ALLOW;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int PPORT_W = $clog2(PORTS_PER_PIPE);
  localparam int PIPE_W = $clog2(NUM_PIPES);
  localparam int TC_W = $clog2(NUM_TC);
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int ROW_W = $clog2(ROWS_PER_BANK);
  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int NODE_W = $clog2(NUM_NODES);
  localparam int NODE_BANK_W = $clog2(NODE_BANKS);
  localparam int NODE_ROWS = NUM_NODES / NODE_BANKS;
  localparam int NODE_ROW_W = $clog2(NODE_ROWS);
  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int UCQ_W = $clog2(NUM_UC_QUEUES);
  localparam int QPP_W = $clog2(QUEUES_PER_PORT);
  localparam int QSEL_W = $clog2(QUEUES_PER_PORT_ALL);
  localparam int LEN_W = $clog2(MAX_FRAME_BYTES + 1);   // 14
  localparam int CCNT_W = $clog2(MAX_FRAME_CELLS + 1);  // 7: cells of one frame
  localparam int CNT_W = CELL_W + 1;                    // cell counters 0..NUM_CELLS
  localparam int SCNT_W = CNT_W + 1;                    // signed cell arithmetic
  localparam int PKT_W = $clog2(MC_PKTS);
  localparam int MCN_W = $clog2(MC_NODES);
  localparam int ROB_W = $clog2(ROB_SLOTS);
  localparam int RQC_W = $clog2(RQ_DEPTH + 1);
  localparam int CTX_W = $clog2(RECLAIM_CTX);
  localparam int ALPHA_W = 4;   // signed log2(alpha), -6 .. 3
  localparam int QUANT_W = 16;  // DWRR quantum, bytes
  localparam int CREDIT_W = 8;  // egress credits per port, cells
  localparam int SECDED_MAX = 8;

  // Check bits of an extended Hamming (SECDED) code over DW data bits
  function automatic int secded_check_bits(input int dw);
    int r;
    r = 1;
    while ((1 << r) < dw + r + 1) r++;
    return r + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Basic types
  // ---------------------------------------------------------------------------
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [PPORT_W-1:0] pport_t;
  typedef logic [TC_W-1:0] tc_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [CCNT_W-1:0] ccnt_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [NODE_W-1:0] node_t;
  typedef logic [PKT_W-1:0] pkt_t;
  typedef logic [ROB_W-1:0] rob_tag_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [NUM_PORTS-1:0] port_map_t;
  typedef logic [NUM_TC-1:0] tc_map_t;
  typedef logic signed [ALPHA_W-1:0] alpha_t;

  // Cell pointer: bank in the low bits
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [BANK_W-1:0] bank;
  } cell_ptr_t;

  typedef enum logic [3:0] {
    DR_NONE           = 4'd0,
    DR_BAD_SIDEBAND   = 4'd1,
    DR_PORT_DISABLED  = 4'd2,
    DR_WATCHDOG       = 4'd3,
    DR_HEADROOM       = 4'd4,
    DR_DT_LIMIT       = 4'd5,
    DR_WRED           = 4'd6,
    DR_NO_CELL        = 4'd7,
    DR_MC_FULL        = 4'd8,
    DR_GIANT          = 4'd9,
    DR_RUNT           = 4'd10,
    DR_ERROR          = 4'd11,
    DR_DRAIN_WATCHDOG = 4'd12,
    DR_DRAIN_DISABLED = 4'd13
  } drop_e;
  localparam int NUM_DROP_REASONS = 14;

  // Bucket a cell is charged to
  typedef enum logic [1:0] {
    BKT_MIN      = 2'd0,
    BKT_SHARED   = 2'd1,
    BKT_LOSSLESS = 2'd2,
    BKT_HEADROOM = 2'd3
  } bucket_e;

  // ---------------------------------------------------------------------------
  // Port sideband
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic err;          // last beat only
    port_map_t bitmap;  // first beat: egress ports
    tc_t tc;            // first beat
    port_t src;         // first beat: ingress port, global index
  } ig_tuser_t;

  typedef struct packed {
    logic err;          // last beat: frame truncated or corrupted inside the block
    logic ecn_ce;       // every beat: CE mark requested
    tc_t tc;            // every beat
    port_t src;         // every beat: ingress port of the frame
  } eg_tuser_t;

  // ---------------------------------------------------------------------------
  // Inter-unit records
  // ---------------------------------------------------------------------------
  // Frame descriptor, stored in INFO per node and cached at each queue head
  typedef struct packed {
    cell_ptr_t head;  // first cell of the frame
    len_t len;        // bytes
    port_t src;       // ingress port
    tc_t tc;
    logic ecn;        // CE mark requested
    logic lossless;
    logic mc;         // multicast copy
    ccnt_t cnt_a;     // unicast: cells in MIN (lossy) or HEADROOM (lossless)
    pkt_t pkt;        // multicast: packet table index
  } info_t;

  // Queue entry: enqueue into stf_qm, job out of stf_qm
  typedef struct packed {
    queue_t queue;
    node_t node;
    info_t info;
  } qentry_t;

  // SOP admission request, stf_ing -> stf_adm
  typedef struct packed {
    port_t src;
    tc_t tc;
    port_map_t bitmap;
  } adm_req_t;

  // Admission answer, stf_adm -> stf_ing, ADM_WAIT cycles after the request
  typedef struct packed {
    logic admit;
    drop_e reason;
    queue_t queue;    // unicast queue
    logic lossless;
    logic mc;
    logic ecn;
    logic headroom;   // lossless frame admitted in XOFF: all its cells to HEADROOM
    logic min_only;   // lossy unicast admitted by its MIN alone: stops at a SHARED cell
  } adm_rsp_t;

  // Per-cell charge, stf_ing -> stf_adm
  typedef struct packed {
    queue_t queue;
    port_t src;
    tc_t tc;
    logic lossless;
    logic mc;
    logic headroom;   // the frame's bucket, fixed at SOP (lossless only)
  } charge_t;

  typedef enum logic [1:0] {
    REL_UC    = 2'd0,  // unicast frame: U, Umin/SHARED or LOSSLESS/HEADROOM, P
    REL_COPY  = 2'd1,  // multicast copy: U[queue]
    REL_MC    = 2'd2,  // multicast packet cells: SHARED, P, multicast cells
    REL_CUT   = 2'd3   // queue cut: U, Umin, SHARED of a queue's lossy part, or one frame
  } rel_kind_e;

  // Release of accounted cells, to stf_adm
  typedef struct packed {
    rel_kind_e kind;
    queue_t queue;
    port_t src;
    tc_t tc;
    logic lossless;
    logic p_only;     // REL_CUT of one lossy frame of a cut queue: P[src][tc] only
    cnt_t ncells;     // cells released (a queue cut may release many)
    cnt_t cnt_a;      // of those, MIN (lossy) or HEADROOM (lossless) cells
  } release_t;

  // Multicast copy completion, stf_rd -> stf_mcr
  typedef struct packed {
    pkt_t pkt;
    node_t node;      // copy node, returned to the copy free list
  } cpy_done_t;

  // Multicast job at EOP, stf_ing -> stf_mcr
  typedef struct packed {
    info_t info;
    port_map_t bitmap;
  } mc_job_t;

  // Per-copy check, stf_mcr -> stf_adm, answered the next cycle
  typedef struct packed {
    queue_t queue;
    ccnt_t ncells;
  } copy_req_t;

  typedef struct packed {
    logic ok;
    logic ecn;
    logic wred;       // refused by WRED (ok low): its U test passed
  } copy_rsp_t;

  // Cell write, stf_ing -> stf_buf (data and link word in one bank op)
  typedef struct packed {
    cell_ptr_t ptr;
    cell_ptr_t link;
    logic [DATA_W-1:0] data;
  } cell_wr_t;

  // Cell read, stf_rd -> stf_buf
  typedef struct packed {
    cell_ptr_t ptr;
    rob_tag_t tag;
    logic drain;      // data dropped at the bank, link returned
    logic wd;         // drain read of the pipe's watchdog drain context
  } cell_rd_t;

  // Cell read return, stf_buf -> stf_rd
  typedef struct packed {
    rob_tag_t tag;
    logic drain;
    logic wd;
    cell_ptr_t ptr;
    cell_ptr_t link;
    logic link_err;   // uncorrectable link word
    logic [DATA_W-1:0] data;
  } cell_rsp_t;

  // Link-only read of the reclaim walker, stf_mcr <-> stf_buf
  typedef struct packed {
    cell_ptr_t ptr;
    ctx_t ctx;
  } link_rd_t;

  typedef struct packed {
    ctx_t ctx;
    cell_ptr_t ptr;
    cell_ptr_t link;
    logic link_err;
  } link_rsp_t;

  // ---------------------------------------------------------------------------
  // Configuration, stf_csr -> units (interface specification, "Register map")
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MEM_LINK = 3'd0,
    MEM_NEXT = 3'd1,
    MEM_INFO = 3'd2,
    MEM_FREE = 3'd3,
    MEM_NONE = 3'd7
  } mem_e;
  localparam int NUM_ECC_MEMS = 4;

  typedef struct packed {
    logic [NUM_PIPES-1:0] ig_en;
    port_map_t port_en;
    tc_map_t lossless_tc;
    logic [NUM_TC-1:0][QPP_W-1:0] tc_qmap;     // TC -> unicast queue in port
    logic [NUM_TC-1:0] tc_mcqmap;              // TC -> multicast queue in port
    cnt_t ll_pool;
    cnt_t hr_pool;
    cnt_t ll_floor;
    logic [NUM_TC-1:0][CNT_W-1:0] xoff_th;
    logic [NUM_TC-1:0][CNT_W-1:0] xon_th;
    logic [CCNT_W+1:0] hr_limit;
    alpha_t alpha_mc;
    logic [NUM_UC_QUEUES-1:0][CNT_W-1:0] qmin;
    logic [NUM_QUEUES-1:0][ALPHA_W-1:0] alpha;
    logic [NUM_QUEUES-1:0] sp;                 // strict priority
    logic [NUM_QUEUES-1:0][QUANT_W-1:0] quantum;
    logic [NUM_PIPES-1:0][CAL_SLOTS-1:0][PPORT_W-1:0] cal;
    logic [NUM_PORTS-1:0][CREDIT_W-1:0] credit_init;
    // error injector: flips inj_mask in the next write to inj_mem
    logic inj_arm;                             // one-cycle pulse
    mem_e inj_mem;
    logic [SECDED_MAX-1:0] inj_mask;           // bit positions 0..7 of the code word
  } cfg_t;

  // Register access that stf_csr forwards to a unit keeping its own registers (interface
  // specification, "Register map": the windows of stf_cng and stf_sch). The request leaves
  // stf_csr's flops the cycle after the APB setup phase. A unit registers it and hands the
  // copy to its parts, which answer in the copy's setup cycle and apply a write at the end
  // of its wr cycle; the unit registers the answer. At a unit's ports: hit and rdata
  // CSR_RSP_LAT cycles after setup, for one cycle; a write applied at the end of the cycle
  // after wr. The windows lie where no address gives PSLVERR: a unit refuses nothing.
  localparam int CSR_UNITS = 1 + NUM_PIPES;  // stf_cng, stf_sch per pipe
  localparam int CSR_UNIT_CNG = 0;
  localparam int CSR_UNIT_SCH = 1;           // + pipe
  localparam int CSR_RSP_LAT = 2;            // request register, answer register

  typedef struct packed {
    logic setup;          // first cycle of a transfer: answer it
    logic write;          // the transfer is a write
    logic wr;             // a write (see above for the edge it applies at)
    logic [15:0] addr;    // byte address, [1:0] zero; held for the transfer
    logic [31:0] wdata;
    logic [3:0] strb;
  } csr_req_t;

  typedef struct packed {
    logic hit;            // addr is a register of this unit
    logic [31:0] rdata;
  } csr_rsp_t;

  // ---------------------------------------------------------------------------
  // Statistics event records (interface specification, "Statistics")
  // ---------------------------------------------------------------------------
  localparam int STAT_W = 64;  // every statistics counter

  // 64-bit flop counters by index in the DROP64 window (0x9400 + 8 x index): DROP[r] at r
  localparam int STAT_C_CPY_WRED = 14;
  localparam int STAT_C_ECC_CORR = 16;
  localparam int STAT_C_ECC_UNCORR = 20;
  localparam int STAT_C_DBL_FREE = 24;
  localparam int STAT_C_DBL_ALLOC = 25;
  localparam int STAT_C_AUDIT = 26;
  localparam int STAT_C_SUP_SRC = 27;
  localparam int STAT_C_SUP_DIS = 28;
  localparam int STAT_C_CPY_DROP = 29;
  localparam int STAT_C_CREDIT_OVF = 30;
  localparam int STAT_C_Q_CUT = 31;
  localparam int STAT_ERR_CTRS = 32;

  // Interrupt events found by the statistics block, one cycle each
  typedef struct packed {
    logic ecc_corr;
    logic ecc_uncorr;
    logic dbl_free;
    logic dbl_alloc;
    logic audit;
    logic credit_ovf;
    logic q_cut;
    logic inj_done;
  } stat_irq_t;

  // One per frame taken at ingress, at its last beat (stf_ing stage 6)
  typedef struct packed {
    logic valid;
    logic drop;       // dropped at SOP or EOP, with reason
    drop_e reason;
    logic q_known;    // unicast and not a SOP BAD_SIDEBAND drop: queue counters count it
    queue_t queue;
    port_t src;
    logic ecn;        // kept unicast frame marked CE
    len_t len;        // saturated at 2^LEN_W - 1
  } stat_fate_t;

  // One per checked (not suppressed) copy, at its queue check answer (stf_mcr S3)
  typedef struct packed {
    logic valid;
    logic ok;         // enqueued; else refused by its queue check
    logic ecn;
    queue_t queue;
    len_t len;
  } stat_copy_t;

  // A frame's last egress beat accepted (stf_rd, with its release)
  typedef struct packed {
    logic valid;
    queue_t queue;
    port_t port;      // egress port, global
    len_t len;
  } stat_tx_t;

  // A drained frame's release (stf_rd drain FIFO); copies count in queue counters only
  typedef struct packed {
    logic valid;
    logic mc;
    drop_e reason;    // DR_DRAIN_DISABLED, DR_DRAIN_WATCHDOG
    queue_t queue;
    port_t src;
    len_t len;
  } stat_drain_t;

  // ---------------------------------------------------------------------------
  // Events and status to stf_csr
  // ---------------------------------------------------------------------------
  typedef struct packed {
    stat_fate_t fate;  // frame fate at its last ingress beat
  } ing_evt_t;

  typedef struct packed {
    stat_tx_t tx;        // excludes drains: one of the two a cycle (one release a cycle)
    stat_drain_t drain;
  } rd_evt_t;

  typedef struct packed {
    logic [1:0] sup_src;   // per copy lane: copy suppressed to the source port
    logic [1:0] sup_dis;   // per copy lane: copy suppressed to a disabled port
    logic [1:0] cpy_drop;  // per copy lane: copy refused by its queue's check
    logic [1:0] wred;      // per copy lane: of cpy_drop, refused by WRED
    stat_copy_t [1:0] copy;  // per copy lane: outcome of a checked copy
  } mcr_evt_t;

  typedef struct packed {
    logic [3:0] corr;    // single-bit errors corrected this cycle
    logic [3:0] uncorr;  // double-bit errors detected this cycle
    logic [NODE_W-1:0] addr;  // lowest-bank error's word address (bank in low bits)
  } ecc_evt_t;

  typedef struct packed {
    logic [2:0] dbl_free;   // refused frees this cycle (4 free ports)
    logic [BANK_W:0] dbl_alloc;  // refused allocations this cycle (one per bank)
    cell_ptr_t ptr;
    logic audit_err;   // allocated count differs from the bitmap or the holders
    logic inj_done;    // free-list error injection applied
    cnt_t free_cells;
  } fcm_evt_t;

  typedef struct packed {
    logic [NUM_PORTS-1:0] credit_ovf;  // excess credit return, saturated
  } sch_evt_t;

  typedef struct packed {
    cnt_t shfree;
    cnt_t shared_used;
    cnt_t ll_used;
    cnt_t hr_used;
    cnt_t mc_used;
    cnt_t leaked;
    cnt_t reclaim;       // released multicast cells not yet freed
    cnt_t reclaim_peak;  // highest reclaim since reset
  } adm_status_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic ccnt_t frame_cells(input len_t len);
    logic [LEN_W:0] sum;
    sum = {1'b0, len} + (LEN_W + 1)'(CELL_BYTES - 1);
    return ccnt_t'(sum >> $clog2(CELL_BYTES));
  endfunction

  function automatic queue_t uc_queue(input port_t port, input logic [QPP_W-1:0] sel);
    return queue_t'({port, sel});
  endfunction

  function automatic queue_t mc_queue(input port_t port, input logic sel);
    return queue_t'(NUM_UC_QUEUES) + queue_t'({port, sel});
  endfunction

  function automatic logic [PIPE_W-1:0] port_pipe(input port_t port);
    return PIPE_W'(port >> PPORT_W);
  endfunction

  // Reset defaults of the accounting (interface specification, "Reset defaults")
  localparam int DEF_LL_POOL = NUM_CELLS / 8;
  localparam int DEF_HR_POOL_FULL = NUM_PORTS * 2 * HR_LIMIT_CELLS;
  localparam int DEF_HR_POOL_CAP = (2 * NUM_CELLS) / 5;
  localparam int DEF_XOFF_TH = DEF_LL_POOL / 16;
  localparam int DEF_XON_TH = DEF_XOFF_TH / 2;
  localparam int DEF_LL_FLOOR = DEF_LL_POOL / 8;
  localparam int DEF_QMIN = 8;
  localparam int DEF_LOSSLESS_TC = 'h18;  // TC 3 and TC 4

  // QMIN at reset of the unicast queue selected by sel: 0 when the reset TC_QMAP feeds it
  // only from lossless TCs (their cells never use MIN), else DEF_QMIN
  function automatic int def_qmin(input int sel);
    int fed;
    int lossy;
    fed = 0;
    lossy = 0;
    for (int k = 0; k < NUM_TC; k++) begin
      if (k * QUEUES_PER_PORT / NUM_TC == sel) begin
        fed++;
        if (((DEF_LOSSLESS_TC >> k) & 1) == 0) lossy++;
      end
    end
    return (fed != 0 && lossy == 0) ? 0 : DEF_QMIN;
  endfunction

  function automatic int def_min_rsv();
    int sum;
    sum = 0;
    for (int sel = 0; sel < QUEUES_PER_PORT; sel++) sum += NUM_PORTS * def_qmin(sel);
    return sum;
  endfunction
  // HR_POOL also leaves the shared pool two maximum frames per port (one arriving, one
  // leaving), so lossy line-rate traffic of any size fits the reset configuration
  localparam int DEF_HR_POOL_ROOM = NUM_CELLS - DEF_LL_POOL - def_min_rsv() - SKID_CELLS -
                                    NUM_PORTS * 2 * MAX_FRAME_CELLS;
  localparam int DEF_HR_POOL_MIN = (DEF_HR_POOL_FULL < DEF_HR_POOL_CAP) ?
                                   DEF_HR_POOL_FULL : DEF_HR_POOL_CAP;
  localparam int DEF_HR_POOL = (DEF_HR_POOL_MIN < DEF_HR_POOL_ROOM) ?
                               DEF_HR_POOL_MIN : DEF_HR_POOL_ROOM;
  localparam int DEF_CREDIT = 8;
  localparam int DEF_QUANTUM = MAX_FRAME_BYTES;

  // ---------------------------------------------------------------------------
  // stf_ing
  // ---------------------------------------------------------------------------
  // Skid FIFO entry: one beat as taken from the port
  typedef struct packed {
    logic sop;          // first beat of a frame (port-side frame tracking)
    logic eop;          // tlast
    ig_tuser_t tuser;
    logic [KEEP_W-1:0] keep;
    logic [DATA_W-1:0] data;
  } ing_beat_t;

  // Sideband of a beat in the admission delay line
  typedef struct packed {
    logic sop;
    logic eop;
    ig_tuser_t tuser;
  } ing_side_t;

  // EOP checks, carried on the last beat
  typedef struct packed {
    logic keep_bad;     // malformed tkeep on any beat of the frame
    logic giant;        // length > MAX_FRAME_BYTES
    logic runt;         // length < MIN_FRAME_BYTES
    logic err;          // tuser.err on the last beat
    logic len_sat;      // length above what len_t holds (statistics saturate)
    len_t len;
  } ing_eop_t;

  // Frame attributes from the SOP answer and the first beat's sideband
  typedef struct packed {
    logic admit;
    queue_t queue;
    logic lossless;
    logic mc;
    logic ecn;
    logic headroom;   // lossless in XOFF at SOP: every cell to HEADROOM
    logic min_only;   // admitted by MIN alone: storing stops at its first SHARED cell
    port_t src;
    tc_t tc;
    port_map_t bitmap;
  } ing_frame_t;

  // ---------------------------------------------------------------------------
  // stf_rd
  // ---------------------------------------------------------------------------
  localparam int TAIL_W = $clog2(CELL_BYTES);

  // Frame job held per port while its reads issue and return
  typedef struct packed {
    queue_t queue;
    node_t node;
    info_t info;
    ccnt_t ncells;    // frame_cells(info.len)
    logic drain;      // read and free, nothing sent
  } rd_frame_t;

  // Reorder-buffer slot: the beat's sideband and, for a frame's last beat, its release
  typedef struct packed {
    pport_t port;
    logic last;                  // last cell of the frame as issued
    logic [TAIL_W-1:0] tail;     // length mod CELL_BYTES (0: full last beat)
    logic ecn;
    port_t src;
    tc_t tc;
    logic mc;
    queue_t queue;
    logic lossless;
    ccnt_t ncells;
    ccnt_t cnt_a;
    pkt_t pkt;                   // multicast: completed at the last beat's egress
    node_t node;
  } rob_meta_t;

  // Free FIFO entry: a drained frame's release waits for its last cell's free
  typedef struct packed {
    logic rel;
    cell_ptr_t ptr;
  } rd_free_t;

  // Release of a drained frame, held until o_rel is free
  typedef struct packed {
    logic wait_free;  // unicast: after the flagged free has gone to stf_fcm
    logic wd;         // drained by the watchdog drain context
    len_t len;
    release_t rel;
    cpy_done_t cpy;   // multicast: the copy completes when its release leaves
  } rd_drel_t;

  // Global egress port of a queue
  function automatic port_t queue_port(input queue_t q);
    queue_t mc_local;
    mc_local = q - queue_t'(NUM_UC_QUEUES);
    if (int'(q) >= NUM_UC_QUEUES) return port_t'(mc_local >> 1);
    return port_t'(q >> QPP_W);
  endfunction

  // ---------------------------------------------------------------------------
  // stf_qm
  // ---------------------------------------------------------------------------
  localparam int QM_ENQ_SRC = NUM_PIPES + 2;  // unicast enqueues, then copies 0 and 1
  // Posted writes: one ring per enqueue source and node memory. A unicast ring, from
  // its last cycle at or below the near-full level (6), takes the 2 writes staged or
  // enqueued and the 7 enqueues still in the ingress pipelines: 15 with nothing
  // drained; a copy ring 8
  localparam int QM_WQ_DEPTH = 16;
  localparam int QM_WQ_NEAR_FREE = 10;        // o_near_full below this many free entries
  localparam int QM_WQ_URGENT = 2;            // a ring head beats reads above this level
  localparam int QM_LL_SLOTS = 2;             // lossless TCs at most (LOSSLESS_TC bits)

  typedef logic [NODE_ROW_W-1:0] node_row_t;

  // Per-queue fetch state of the head's INFO and of its successor (NEXT[head])
  typedef enum logic [1:0] {
    HS_VALID = 2'd0,  // head INFO cached (or queue empty)
    HS_PEND  = 2'd1,  // INFO read waiting for its channel
    HS_BUSY  = 2'd2   // INFO read in the channel or in flight
  } qm_hstate_e;

  typedef enum logic [1:0] {
    NS_NONE  = 2'd0,  // head is the tail (or queue empty)
    NS_VALID = 2'd1,  // successor known
    NS_PEND  = 2'd2,  // NEXT read waiting for its channel
    NS_BUSY  = 2'd3   // NEXT read in the channel or in flight
  } qm_nstate_e;

  // Head fetch request of one channel (one per egress pipe)
  typedef struct packed {
    logic valid;
    queue_t queue;
    node_t node;
  } qm_fetch_t;

  // Queue cut sequence
  typedef enum logic [2:0] {
    CUT_IDLE = 3'd0,
    CUT_SUMS = 3'd1,  // counts captured: lossy release and leak report out
    CUT_READ = 3'd2,  // INFO read of the walked node waits for its bank
    CUT_WAIT = 3'd3,  // INFO read in flight
    CUT_SEND = 3'd4,  // release or completion of the walked node
    CUT_HEAD = 3'd5   // release or completion of the head, from its tag
  } qm_cut_e;

  // Tag of a node's successor, kept beside it in NEXT: what a cut needs when the
  // successor's INFO is the bad word. A copy: its packet; a unicast frame: src, tc,
  // lossless and headroom (its cnt_a is all its cells or none).
  localparam int QM_UC_TAG_W = PORT_W + TC_W + 2;
  localparam int QM_TAG_W = (PKT_W > QM_UC_TAG_W) ? PKT_W : QM_UC_TAG_W;

  typedef logic [QM_TAG_W-1:0] qm_tag_t;

  typedef struct packed {
    port_t src;
    tc_t tc;
    logic lossless;
    logic headroom;
  } qm_uc_tag_t;

  // The tag of a frame or copy, from its INFO fields
  function automatic qm_tag_t qm_tag(input logic mc, input pkt_t pkt, input port_t src,
                                     input tc_t tc, input logic lossless, input ccnt_t cnt_a);
    qm_uc_tag_t uc;
    if (mc) return qm_tag_t'(pkt);
    uc.src = src;
    uc.tc = tc;
    uc.lossless = lossless;
    uc.headroom = lossless && (cnt_a != '0);
    return qm_tag_t'(uc);
  endfunction

  // NEXT word: successor and its tag
  typedef struct packed {
    qm_tag_t tag;
    node_t node;
  } qm_next_t;

  // INFO word: the frame descriptor (head cell in the top bits) and the predecessor
  // at enqueue, which a cut walks back from the tail
  typedef struct packed {
    info_t info;
    node_t prev;
  } qm_info_t;

  // One frame or copy entering (enqueue) or leaving (job) a queue's counts
  typedef struct packed {
    logic valid;
    queue_t queue;
    ccnt_t cells;
    ccnt_t cnt_a;
    logic lossless;
  } qm_cnt_ev_t;

  // ---------------------------------------------------------------------------
  // stf_sch shapers (interface specification, "Shapers")
  // ---------------------------------------------------------------------------
  localparam int SHP_FRAC_W = 19;   // token fraction bits: 2^-19 byte
  localparam int SHP_RATE_W = 22;   // 2^-19 byte a cycle
  localparam int SHP_BURST_W = 18;  // bytes
  localparam int SHP_OVH_W = 8;     // bytes per frame
  localparam int SHP_TOK_INT_W = SHP_BURST_W + 2;  // sign and the carry of T + refill
  localparam int SHP_TOK_W = SHP_TOK_INT_W + SHP_FRAC_W;
  localparam int SHP_QBUCKETS = PORTS_PER_PIPE * QUEUES_PER_PORT_ALL;  // port buckets follow
  localparam int SHP_BUCKETS = SHP_QBUCKETS + PORTS_PER_PIPE;          // per pipe
  localparam int SHP_WHEEL_W = $clog2(SHP_BUCKETS);
  localparam int SHP_PERIOD = 2 ** SHP_WHEEL_W;  // refresh wheel, cycles
  localparam int DEF_SHP_BURST = 16384;
  localparam int DEF_SHP_OVERHEAD = 20;  // preamble and inter-frame gap

  typedef logic [SHP_RATE_W-1:0] shp_rate_t;
  typedef logic [SHP_BURST_W-1:0] shp_burst_t;
  typedef logic [SHP_OVH_W-1:0] shp_ovh_t;
  typedef logic signed [SHP_TOK_W-1:0] shp_tok_t;
  typedef logic [SHP_WHEEL_W-1:0] shp_bkt_t;  // bucket of a pipe, wheel slot

  localparam shp_rate_t SHP_RATE_UNLIMITED = '0;  // reset value: reads 0 like an unmapped address

  // Register of a bucket: address bits [3:2] in the shaper window
  typedef enum logic [1:0] {
    SHP_REG_RATE   = 2'd0,
    SHP_REG_BURST  = 2'd1,
    SHP_REG_TOKENS = 2'd2,
    SHP_REG_NONE   = 2'd3
  } shp_reg_e;

  // Refresh wheel: queue buckets, then port buckets, then idle slots up to the period
  typedef enum logic [1:0] {
    SHP_WH_QUEUE = 2'd0,
    SHP_WH_PORT  = 2'd1,
    SHP_WH_IDLE  = 2'd2
  } shp_wheel_e;

  // ---------------------------------------------------------------------------
  // stf_adm internals
  // ---------------------------------------------------------------------------
  localparam int ADM_NUM_REL = 5 + MC_REL_LANES;  // release ports: ing 0/1, rd 0/1, qm, mcr
  localparam int ADM_NUM_LEAK = 5;  // leak reports: qm, rd 0/1, mcr, fcm
  localparam int ADM_NUM_QREL = 5;  // the first five can release queue and lossless cells
  localparam int ADM_REL_QM = 2 * NUM_PIPES;  // the stf_qm port (cuts), after ing 0/1 and rd 0/1
  localparam int ADM_LL_SLOTS = QM_LL_SLOTS;  // LOSSLESS_TC bits at most: HR and XOFF slots a port
  // HR of a PG: admitted HEADROOM frames see HR < HR_LIMIT (<= 511), plus the 3 cells of
  // the pipe the SOP sample misses and the one frame in progress (<= 72): below 1024
  localparam int ADM_HR_W = 10;
  localparam int NUM_PG = NUM_PORTS * NUM_TC;
  localparam int PG_W = PORT_W + TC_W;
  localparam int ADM_MCQ_W = $clog2(NUM_MC_QUEUES);
  localparam int ALPHA_MIN = -6;
  localparam int ALPHA_MAX = 3;
  localparam int THR_W = CNT_W + ALPHA_MAX;  // alpha x SHFREE
  localparam int UMC_W = CNT_W + ALPHA_MAX;  // U of a multicast queue (copies count packet cells)
  localparam int RSV_W = CNT_W + UCQ_W;      // MIN_RSV: MIN space of all queues

  // An alpha code as every test uses it: codes below ALPHA_MIN act as ALPHA_MIN, above
  // ALPHA_MAX as ALPHA_MAX (interface specification, "Register map")
  function automatic alpha_t alpha_clamp(input alpha_t code);
    if (code < alpha_t'(ALPHA_MIN)) return alpha_t'(ALPHA_MIN);
    if (code > alpha_t'(ALPHA_MAX)) return alpha_t'(ALPHA_MAX);
    return code;
  endfunction

  typedef logic [PG_W-1:0] pg_t;  // {ingress port, TC}
  typedef logic [ADM_HR_W-1:0] adm_hr_t;  // HR of a lossless slot

  // A charge as seen by the per-queue counters
  typedef struct packed {
    logic valid;    // unicast cell: U[queue] += 1
    logic lossy;    // lossy unicast: MIN while Umin < QMIN, else SHARED
    queue_t queue;
  } adm_q_chg_t;

  // A release as seen by the per-queue counters
  typedef struct packed {
    logic u_valid;     // U[queue] -= n
    logic umin_valid;  // lossy unicast: Umin[queue] -= a
    queue_t queue;
    cnt_t n;
    cnt_t a;
  } adm_q_rel_t;

  // A charge as seen by the per-PG counters
  typedef struct packed {
    logic valid;     // P[pg] += 1
    logic lossless;  // lossless unicast cell
    logic headroom;  // to HEADROOM (the frame's SOP bucket), else LOSSLESS
    pg_t pg;
  } adm_pg_chg_t;

  // A release as seen by the per-PG counters
  typedef struct packed {
    logic p_valid;   // P[pg] -= n
    logic hr_valid;  // lossless: HEADROOM of the PG first, the rest from LOSSLESS
    pg_t pg;
    cnt_t n;
  } adm_pg_rel_t;

  // ---------------------------------------------------------------------------
  // stf_cng: WRED and ECN (interface specification, "WRED and ECN")
  // ---------------------------------------------------------------------------
  localparam int CNG_POINTS = 4;  // 0/1 SOP of pipe 0/1, 2/3 copy lanes 0/1
  localparam int LFSR_W = 16;
  localparam int SLOPE_W = 4;
  localparam logic [LFSR_W-1:0] LFSR_SEED_RESET = 16'hACE1;  // + point

  typedef logic [LFSR_W-1:0] lfsr_t;

  // WRED profile: eight shared, a profile index per queue
  localparam int WRED_PROFILES = 8;
  localparam int WRED_PROF_W = $clog2(WRED_PROFILES);
  typedef struct packed {
    cnt_t min_th;
    cnt_t max_th;
    logic [SLOPE_W-1:0] slope;  // hit when LFSR < (U - min) << slope
    logic wred_en;
    logic ecn_en;               // a hit marks instead of dropping
  } wred_prof_t;

  // ---------------------------------------------------------------------------
  // stf_mcr
  // ---------------------------------------------------------------------------
  localparam int MC_JOB_DEPTH = 8;            // job FIFO entries
  localparam int MC_OUT_DEPTH = 16;           // copy pairs in S1 .. S3 and the hand-off FIFO
  localparam int MC_CHK_WAIT = 4;             // S2 copy check to its answer in S3 (registered)
  localparam int MC_RC_W = $clog2(NUM_PORTS + 2);  // refcount: copies + 1
  localparam int MCQ_W = $clog2(NUM_MC_QUEUES);
  localparam int MC_QCNT_W = MCN_W + 1;       // copies held by one multicast queue
  localparam int MC_FREEN_W = MCN_W + 1;      // free copy nodes
  localparam int MC_FREEP_W = PKT_W + 1;      // free packet entries
  // A free count scaled by alpha (at most 2^ALPHA_MAX)
  localparam int MC_LIM_W = ((MC_FREEN_W > MC_FREEP_W) ? MC_FREEN_W : MC_FREEP_W) + ALPHA_MAX;
  localparam int MC_TBL_BANKS = 2;            // packet table banks, by index low bit
  // Copy completion at stf_mcr (with its REL_COPY at stf_adm) to the packet's REL_MC
  localparam int MC_REL_LAG = 5;

  typedef logic [MCN_W-1:0] mc_node_t;        // copy node k (node id = NUM_CELLS + k)
  typedef logic [MCQ_W-1:0] mcq_t;            // multicast queue within the MC queues
  typedef logic signed [MC_RC_W+1:0] mc_rc_delta_t;     // refcount change in one cycle
  typedef logic signed [MC_QCNT_W+1:0] mc_cnt_delta_t;  // counter arithmetic

  // Packet table entry: what the reclaim walker needs
  typedef struct packed {
    cell_ptr_t head;
    ccnt_t cells;
  } mc_pkt_t;

  // What a packet's REL_MC carries; one release table copy per completion lane
  typedef struct packed {
    ccnt_t cells;
    port_t src;
    tc_t tc;
  } mc_rel_t;

  // One copy lane of a replication pair
  typedef struct packed {
    logic chk;        // copy to check (not suppressed)
    logic sup_src;
    logic sup_dis;
    logic dt_drop;    // refused by the copy-node or packet-entry threshold
    mcq_t mcq;
    mc_node_t node;
  } mc_lane_t;

  // Up to two copies of one job, in bitmap order
  typedef struct packed {
    mc_lane_t [1:0] lane;
    info_t info;
    logic first;      // first pair of the job: takes the extra reference
    logic last;       // last pair of the job: drops it
  } mc_pair_t;

  // Copy pair waiting for stf_qm
  typedef struct packed {
    logic [1:0] valid;
    logic [1:0] ecn;
    mcq_t [1:0] mcq;
    mc_node_t [1:0] node;
    info_t info;
  } mc_out_t;

  // ---------------------------------------------------------------------------
  // PFC watchdog (stf_cng_wd, interface specification "PFC watchdog")
  // ---------------------------------------------------------------------------
  localparam int WD_TIMER_W = 16;  // ticks, and cycles per tick
  localparam int WD_STORM_WORDS = (NUM_UC_QUEUES + 31) / 32;
  localparam int WD_CNT_GROUP = 16;  // entry and exit popcount: groups, then their sum
  localparam int WD_DEF_TICK = 42500;  // 100 us at 425 MHz
  localparam int WD_DEF_DETECT = 2000;  // 200 ms
  localparam int WD_DEF_RESTORE = 2000;

  typedef logic [WD_TIMER_W-1:0] wd_timer_t;
  typedef logic [NUM_UC_QUEUES-1:0] ucq_map_t;

  // Storm entry and exit pulses, to stf_csr (IRQ bits 8 and 9)
  typedef struct packed {
    logic entry;  // one or more queues entered storm this cycle
    logic exit;   // one or more queues left storm this cycle
  } wd_evt_t;

  // Drain context of stf_rd: one drained frame at a time
  typedef struct packed {
    queue_t queue;
    info_t info;
    ccnt_t ncells;
  } rd_wd_frame_t;

endpackage
