// Header check of stf_csr: every register of sw/stf_regs.h read, written and swept over
// APB against the header's offsets, masks and reset values (PORT_EN, LOSSLESS_TC, TC_QMAP,
// pools, thresholds and QMIN also in o_cfg); counters and their writes, logs, interrupts
// and refused writes; the unit windows through a unit that keeps the window protocol
// (csr_req_t). Event inputs are packed by hand from the stf_pkg records (MSB first).
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vstf_csr.h"
#include "stf_regs.h"
#include "verilated.h"

namespace {

constexpr int clog2(uint64_t x) {
  int n = 0;
  while ((1ull << n) < x) n++;
  return n;
}

// Port encodings, from the build parameters of the header
constexpr int PORT_W = clog2(STF_NUM_PORTS);
constexpr int CELL_W = clog2(STF_NUM_CELLS);
constexpr int CNT_W = CELL_W + 1;
constexpr int NODE_W = clog2(STF_NUM_CELLS + STF_NUM_CELLS / 4);
constexpr int QUEUE_W = clog2(STF_NUM_QUEUES);
constexpr int BANK_W = clog2(STF_NUM_BANKS);
constexpr int LEN_W = 14;
// stat_fate_t {valid, drop, reason[4], q_known, queue, src, ecn, len}
constexpr int FATE_W = 8 + QUEUE_W + PORT_W + LEN_W;
// rd_evt_t {tx {valid, queue, port, len}, drain {valid, mc, reason[4], queue, src, len}}
constexpr int DRAIN_W = 6 + QUEUE_W + PORT_W + LEN_W;
constexpr int TX_W = 1 + QUEUE_W + PORT_W + LEN_W;
constexpr int RD_W = TX_W + DRAIN_W;
// mcr_evt_t {sup_src[2], sup_dis[2], cpy_drop[2], wred[2], copy[1:0] {valid, ok, ecn, queue, len}}
constexpr int COPY_W = 3 + QUEUE_W + LEN_W;
constexpr int MCR_FLAGS = 2 * COPY_W;
// fcm_evt_t {dbl_free[3], dbl_alloc[BANK_W+1], ptr, audit_err, inj_done, free_cells}
constexpr int FCM_PTR = CNT_W + 2;
constexpr int FCM_DBL_ALLOC = FCM_PTR + CELL_W;
constexpr int FCM_DBL_FREE = FCM_DBL_ALLOC + BANK_W + 1;
constexpr int ECC_W = 8 + NODE_W;      // {corr[4], uncorr[4], addr}
constexpr int MIN_WAITS = STF_STATS_MIN_WAIT;
constexpr int MAX_WAITS = 64;  // no events here: a statistics access takes its first slot
// adm_req_t {src, tc[3], bitmap}
constexpr int ADM_REQ_W = PORT_W + 3 + STF_NUM_PORTS;
constexpr int ADM_REQ_TC = STF_NUM_PORTS;
constexpr int LL_WINDOW = 6;  // LOSSLESS_TC rule: SOP requests in the decision cycle and 5 before
constexpr int CFG_INJ_MASK = 0;        // cfg_t ends {inj_arm, inj_mem[3], inj_mask[8]}
constexpr int CFG_INJ_MEM = 8;
constexpr int CFG_INJ_ARM = 11;
// Field offsets of cfg_t (stf_pkg), from its low end up to port_en
constexpr int QPP_W = clog2(STF_QUEUES_PER_PORT);
constexpr int CCNT_W = clog2(9216 / 128 + 1);  // cells of a 9,216-byte frame, 128 bytes a cell
constexpr int CFG_CREDIT_INIT = 12;
constexpr int CFG_CAL = CFG_CREDIT_INIT + STF_NUM_PORTS * 8;
constexpr int CFG_QUANTUM = CFG_CAL + STF_NUM_PIPES * STF_CAL_SLOTS * clog2(STF_PORTS_PER_PIPE);
constexpr int CFG_SP = CFG_QUANTUM + STF_NUM_QUEUES * 16;
constexpr int CFG_ALPHA = CFG_SP + STF_NUM_QUEUES;
constexpr int CFG_QMIN = CFG_ALPHA + STF_NUM_QUEUES * 4;
constexpr int CFG_ALPHA_MC = CFG_QMIN + STF_NUM_UC_QUEUES * CNT_W;
constexpr int CFG_HR_LIMIT = CFG_ALPHA_MC + 4;
constexpr int CFG_XON_TH = CFG_HR_LIMIT + CCNT_W + 2;
constexpr int CFG_XOFF_TH = CFG_XON_TH + STF_NUM_TC * CNT_W;
constexpr int CFG_LL_FLOOR = CFG_XOFF_TH + STF_NUM_TC * CNT_W;
constexpr int CFG_TC_MCQMAP = CFG_LL_FLOOR + 3 * CNT_W;
constexpr int CFG_TC_QMAP = CFG_TC_MCQMAP + STF_NUM_TC;
constexpr int CFG_LOSSLESS_TC = CFG_TC_QMAP + STF_NUM_TC * QPP_W;
constexpr int CFG_PORT_EN = CFG_LOSSLESS_TC + STF_NUM_TC;

// Unit window protocol (stf_pkg csr_req_t, csr_rsp_t)
constexpr int CSR_RSP_LAT = 2;
constexpr int REQ_STRB = 0;  // o_ureq fields, LSB first
constexpr int REQ_WDATA = 4;
constexpr int REQ_ADDR = 36;
constexpr int REQ_WR = 52;
constexpr int REQ_SETUP = 54;
constexpr int RSP_W = 33;  // hit, rdata

Vstf_csr* dut;
int fails;
int last_waits;
std::mt19937 rng;
uint64_t ureq_held;  // the request the unit registered at the last edge
std::map<uint32_t, uint32_t> unit_regs;  // window registers written, by address

void fail(const std::string& what, uint32_t addr, uint32_t exp, uint32_t got) {
  fails++;
  if (fails <= 20) {
    printf("FAIL %s addr 0x%04x expected 0x%08x got 0x%08x\n", what.c_str(), addr, exp, got);
  }
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type set_bits(T& sig, int lsb, int width,
                                                                    uint64_t val) {
  for (int i = 0; i < width; i++) {
    T bit = T(1) << (lsb + i);
    sig = ((val >> i) & 1) ? (sig | bit) : (sig & ~bit);
  }
}

template <std::size_t N>
void set_bits(VlWide<N>& sig, int lsb, int width, uint64_t val) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t bit = 1u << (b % 32);
    sig[b / 32] = ((val >> i) & 1) ? (sig[b / 32] | bit) : (sig[b / 32] & ~bit);
  }
}

template <std::size_t N>
uint32_t get_bits(const VlWide<N>& sig, int lsb, int width) {
  uint32_t v = 0;
  for (int i = 0; i < width; i++) v |= ((sig[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1u) << i;
  return v;
}

template <typename T>
void clear(T& sig) {
  if constexpr (std::is_integral<T>::value) {
    sig = 0;
  } else {
    for (std::size_t i = 0; i < sizeof(sig) / sizeof(sig[0]); i++) sig[i] = 0;
  }
}

// Pulse inputs are cleared after every edge
void clear_events() {
  clear(dut->i_ing_evt);
  clear(dut->i_rd_evt);
  clear(dut->i_mcr_evt);
  clear(dut->i_sch_evt);
  set_bits(dut->i_fcm_evt, CNT_W, FCM_DBL_FREE + 3 - CNT_W, 0);  // all but free_cells
  clear(dut->i_ecc_evt);
  dut->i_inj_done = 0;
  dut->i_wd_evt = 0;
  clear(dut->i_q_cut);
  dut->i_adm_req_valid = 0;
  clear(dut->i_adm_req);
}

bool in_window(uint32_t a) {
  return (a >= STF_WIN_LFSR_BASE && a <= STF_WIN_LFSR_END) ||
         (a >= STF_WIN_PFC_WD_BASE && a <= STF_WIN_PFC_WD_END) ||
         (a >= STF_WIN_SHAPER_BASE && a <= STF_WIN_SHAPER_END) ||
         (a >= STF_WIN_WRED_BASE && a <= STF_WIN_WRED_END);
}

// A window register not written reads a value of its address
uint32_t unit_value(uint32_t a) {
  auto it = unit_regs.find(a);
  return it != unit_regs.end() ? it->second : (a * 0x9E3779B1u) ^ 0x5A5A0000u;
}

// The shapers answer as stf_sch of pipe 0, the rest as stf_cng
int window_unit(uint32_t a) { return (a >= STF_WIN_SHAPER_BASE && a <= STF_WIN_SHAPER_END) ? 1 : 0; }

// A unit as the protocol has it: the request registered at one edge, the answer at the
// next (CSR_RSP_LAT), a write applied with the answer
void unit_edge(uint64_t ureq) {
  clear(dut->i_ursp);
  uint32_t a = (ureq_held >> REQ_ADDR) & 0xFFFFu;
  if (((ureq_held >> REQ_SETUP) & 1) && in_window(a)) {
    set_bits(dut->i_ursp, window_unit(a) * RSP_W + 32, 1, 1);
    set_bits(dut->i_ursp, window_unit(a) * RSP_W, 32, unit_value(a));
  }
  if (((ureq_held >> REQ_WR) & 1) && in_window(a)) {
    uint32_t old = unit_value(a), wdata = (ureq_held >> REQ_WDATA) & 0xFFFFFFFFu;
    uint32_t strb = (ureq_held >> REQ_STRB) & 0xFu, merged = 0;
    for (int i = 0; i < 4; i++) merged |= (((strb >> i) & 1) ? wdata : old) & (0xFFu << (8 * i));
    unit_regs[a] = merged;
  }
  ureq_held = ureq;
}

void tick() {
  uint64_t ureq = dut->o_ureq;
  dut->i_clk = 1;
  dut->eval();
  unit_edge(ureq);
  dut->i_clk = 0;
  dut->eval();
  clear_events();
  dut->eval();
}

struct Apb {
  uint32_t data;
  bool err;
};

bool ctr_low(uint32_t addr);

Apb apb(bool write, uint32_t addr, uint32_t wdata = 0, uint32_t strb = 0xF) {
  dut->i_psel = 1;
  dut->i_penable = 0;
  dut->i_pwrite = write;
  dut->i_paddr = addr;
  dut->i_pwdata = wdata;
  dut->i_pstrb = strb;
  dut->i_pprot = 0;
  dut->eval();
  tick();
  dut->i_penable = 1;
  dut->eval();
  // Statistics reads and counter writes have wait states; other accesses none
  int waits = 0;
  while (!dut->o_pready && waits <= MAX_WAITS) {
    tick();
    waits++;
  }
  if (!dut->o_pready) fail("PREADY low after the wait states", addr, 1, 0);
  bool stats = (addr & 0xFFFCu) >= 0x6000u || ((addr & 0xFFFCu) >= 0x3000u && (addr & 0xFFFCu) < 0x3400u);
  // LOSSLESS_TC and TC_QMAP writes: one wait state (their rule is taken in that cycle)
  bool ll_reg = (addr & 0xFFFCu) == STF_LOSSLESS_TC || (addr & 0xFFFCu) == STF_TC_QMAP;
  if (write && ll_reg && waits != 1) fail("LOSSLESS_TC/TC_QMAP write wait states", addr, 1, waits);
  if (write && !ll_reg && waits > 0 && !ctr_low(addr & 0xFFFCu) && !in_window(addr & 0xFFFCu)) {
    fail("wait state on a write", addr, 0, waits);
  }
  if (!write && stats && !dut->o_pslverr && waits < MIN_WAITS) {
    fail("statistics read wait states", addr, MIN_WAITS, waits);
  }
  if (write && ctr_low(addr & 0xFFFCu) && waits < MIN_WAITS) fail("counter write wait states", addr, MIN_WAITS, waits);
  // Unit windows: a write waits a cycle for the unit, a read for its registered answer
  if (in_window(addr & 0xFFFCu) && waits != (write ? 1 : CSR_RSP_LAT + 1)) {
    fail("window wait states", addr, write ? 1 : CSR_RSP_LAT + 1, waits);
  }
  last_waits = waits;
  Apb r{dut->o_prdata, dut->o_pslverr != 0};
  tick();
  dut->i_psel = 0;
  dut->i_penable = 0;
  dut->eval();
  return r;
}

uint32_t rd(uint32_t addr) { return apb(false, addr).data; }
void wr(uint32_t addr, uint32_t data, uint32_t strb = 0xF) { apb(true, addr, data, strb); }

enum Kind { RO, RW, W1C, CTR, CTRH };  // CTR: writable 64-bit counter, CTRH its high word
struct Reg {
  std::string name;
  uint32_t addr;
  uint32_t reset;
  uint32_t mask;  // RW bits
  Kind kind;
  uint32_t cur;   // expected value now
};
std::vector<Reg> regs;

void add(const std::string& name, uint32_t addr, uint32_t reset, uint32_t mask, Kind kind) {
  regs.push_back({name, addr, reset, mask, kind, reset});
}

std::string idx(const char* name, int i) { return std::string(name) + "[" + std::to_string(i) + "]"; }

void build_table() {
  add("ID", STF_ID, STF_ID_RESET, 0, RO);
  add("BUILD", STF_BUILD, STF_BUILD_RESET, 0, RO);
  add("CTRL", STF_CTRL, STF_CTRL_RESET, STF_CTRL_MASK, RW);
  add("STATUS", STF_STATUS, STF_STATUS_RESET, 0, RO);
  add("IRQ_STATUS", STF_IRQ_STATUS, STF_IRQ_RESET, 0, W1C);
  add("IRQ_ENABLE", STF_IRQ_ENABLE, STF_IRQ_RESET, STF_IRQ_MASK, RW);
  add("PORT_EN", STF_PORT_EN, STF_PORT_EN_RESET, STF_PORT_EN_MASK, RW);
  add("LOSSLESS_TC", STF_LOSSLESS_TC, STF_LOSSLESS_TC_RESET, STF_LOSSLESS_TC_MASK, RW);
  add("TC_QMAP", STF_TC_QMAP, STF_TC_QMAP_RESET, STF_TC_QMAP_MASK, RW);
  add("TC_MCQMAP", STF_TC_MCQMAP, STF_TC_MCQMAP_RESET, STF_TC_MCQMAP_MASK, RW);
  add("ALPHA_MC", STF_ALPHA_MC, STF_ALPHA_MC_RESET, STF_ALPHA_MASK, RW);
  add("HR_LIMIT", STF_HR_LIMIT, STF_HR_LIMIT_RESET, STF_HR_LIMIT_MASK, RW);
  add("LL_POOL", STF_LL_POOL, STF_LL_POOL_RESET, STF_CELLS_MASK, RW);
  add("HR_POOL", STF_HR_POOL, STF_HR_POOL_RESET, STF_CELLS_MASK, RW);
  add("LL_FLOOR", STF_LL_FLOOR, STF_LL_FLOOR_RESET, STF_CELLS_MASK, RW);
  for (int g = 0; g < STF_NUM_TC; g++) {
    add(idx("XOFF_TH", g), STF_XOFF_TH(g), STF_XOFF_TH_RESET, STF_CELLS_MASK, RW);
    add(idx("XON_TH", g), STF_XON_TH(g), STF_XON_TH_RESET, STF_CELLS_MASK, RW);
  }
  add("SHFREE", STF_SHFREE, 0, 0, RO);  // status inputs held at 0
  add("SHARED_USED", STF_SHARED_USED, 0, 0, RO);
  add("LL_USED", STF_LL_USED, 0, 0, RO);
  add("HR_USED", STF_HR_USED, 0, 0, RO);
  add("MC_USED", STF_MC_USED, 0, 0, RO);
  add("FREE_CELLS", STF_FREE_CELLS, 0, 0, RO);
  add("LEAKED", STF_LEAKED, 0, 0, RO);
  add("RECLAIM", STF_RECLAIM, 0, 0, RO);
  add("INJ_CTRL", STF_INJ_CTRL, STF_INJ_CTRL_RESET, STF_INJ_CTRL_MASK, RW);
  for (int p = 0; p < STF_NUM_PIPES; p++) {
    for (int s = 0; s < STF_CAL_SLOTS; s++) {
      add("CAL[" + std::to_string(p) + "][" + std::to_string(s) + "]", STF_CAL(p, s),
          STF_CAL_RESET(s), STF_CAL_MASK, RW);
    }
  }
  for (int i = 0; i < STF_NUM_PORTS; i++) {
    add(idx("CREDIT_INIT", i), STF_CREDIT_INIT(i), STF_CREDIT_INIT_RESET, STF_CREDIT_INIT_MASK, RW);
  }
  for (int q = 0; q < STF_NUM_QUEUES; q++) {
    add(idx("QCFG", q), STF_QCFG(q), STF_QCFG_RESET, STF_QCFG_MASK, RW);
    add(idx("QMIN", q), STF_QMIN(q), STF_QMIN_RESET(q), STF_QMIN_MASK(q), RW);
    add(idx("QUANTUM", q), STF_QUANTUM(q), STF_QUANTUM_RESET, STF_QUANTUM_MASK, RW);
    add(idx("QDEPTH", q), STF_QDEPTH(q), 0, 0, RO);
  }
  for (int i = 0; i < STF_NUM_PORTS; i++) {
    add(idx("RX_FRAMES", i), STF_RX_FRAMES(i), 0, 0, RO);
    add(idx("TX_FRAMES", i), STF_TX_FRAMES(i), 0, 0, RO);
    add(idx("DROP_FRAMES", i), STF_DROP_FRAMES(i), 0, 0, RO);
  }
  for (int r = 0; r < STF_NUM_DROP_REASONS; r++) add(idx("DROP", r), STF_DROP(r), 0, 0, RO);
  for (int m = 0; m < STF_NUM_ECC_MEMS; m++) {
    add(idx("ECC_CORR", m), STF_ECC_CORR(m), 0, 0, RO);
    add(idx("ECC_UNCORR", m), STF_ECC_UNCORR(m), 0, 0, RO);
    add(idx("ECC_ADDR", m), STF_ECC_ADDR(m), 0, 0, RO);
  }
  add("DBL_FREE", STF_DBL_FREE, 0, 0, RO);
  add("DBL_ALLOC", STF_DBL_ALLOC, 0, 0, RO);
  add("ERR_CELL", STF_ERR_CELL, 0, 0, RO);
  add("AUDIT_ERR", STF_AUDIT_ERR, 0, 0, RO);
  add("SUP_SRC", STF_SUP_SRC, 0, 0, RO);
  add("SUP_DIS", STF_SUP_DIS, 0, 0, RO);
  add("CPY_DROP", STF_CPY_DROP, 0, 0, RO);
  add("CPY_WRED", STF_CPY_WRED, 0, 0, RO);
  add("CREDIT_OVF", STF_CREDIT_OVF, 0, 0, RO);
  add("Q_CUT", STF_Q_CUT, 0, 0, RO);
  // Statistics window: every 64-bit word pair, and the PG and watermark registers
  for (int q = 0; q < STF_NUM_QUEUES; q++) {
    for (uint32_t k = 0; k < STF_Q_CNT_FIELDS; k++) {
      Kind kind = (k == 7) ? RO : CTR;
      add("Q_CNT[" + std::to_string(q) + "][" + std::to_string(k) + "]", STF_Q_CNT(q, k), 0, 0, kind);
      add("Q_CNT_HI", STF_Q_CNT(q, k) + 4, 0, 0, (kind == CTR) ? CTRH : RO);
    }
    add(idx("QDEPTH_WM", q), STF_QDEPTH_WM(q), 0, 0, RO);  // a write restarts it
  }
  for (int i = 0; i < STF_NUM_PORTS; i++) {
    for (uint32_t k = 0; k < STF_P_CNT_FIELDS; k++) {
      Kind kind = (k >= 6) ? RO : CTR;
      add("P_CNT[" + std::to_string(i) + "][" + std::to_string(k) + "]", STF_P_CNT(i, k), 0, 0, kind);
      add("P_CNT_HI", STF_P_CNT(i, k) + 4, 0, 0, (kind == CTR) ? CTRH : RO);
    }
    for (int g = 0; g < STF_NUM_TC; g++) {
      add("PG_CELLS", STF_PG_CELLS(i, g), 0, 0, RO);
      add("PG_HR_WM", STF_PG_HR_WM(i, g), 0, 0, RO);
      add("XOFF_CNT", STF_XOFF_CNT(i, g), 0, 0, CTR);
      add("XOFF_CNT_HI", STF_XOFF_CNT(i, g) + 4, 0, 0, CTRH);
      add("PAUSE_CNT", STF_PAUSE_CNT(i, g), 0, 0, CTR);
      add("PAUSE_CNT_HI", STF_PAUSE_CNT(i, g) + 4, 0, 0, CTRH);
    }
  }
  std::vector<uint32_t> c64;
  for (int r = 0; r < STF_NUM_DROP_REASONS; r++) c64.push_back(STF_DROP64(r));
  for (int m = 0; m < STF_NUM_ECC_MEMS; m++) {
    c64.push_back(STF_ECC_CORR64(m));
    c64.push_back(STF_ECC_UNCORR64(m));
  }
  for (uint32_t a : {STF_DBL_FREE64, STF_DBL_ALLOC64, STF_AUDIT_ERR64, STF_SUP_SRC64,
                     STF_SUP_DIS64, STF_CPY_DROP64, STF_CREDIT_OVF64, STF_Q_CUT64,
                     STF_CPY_WRED64}) {
    c64.push_back(a);
  }
  for (uint32_t a : c64) {
    add("CTR64", a, 0, 0, CTR);
    add("CTR64_HI", a + 4, 0, 0, CTRH);
  }
}

bool ctr_low(uint32_t addr) {
  for (const auto& r : regs) {
    if (r.addr == addr) return r.kind == CTR;
  }
  return false;
}

Reg* find(uint32_t addr) {
  for (auto& r : regs) {
    if (r.addr == addr) return &r;
  }
  return nullptr;
}

// The configuration the units see (o_cfg) follows PORT_EN, LOSSLESS_TC, TC_QMAP and the
// pool, threshold and QMIN fields: the value read is the value in use
bool has_cfg_image(uint32_t addr) {
  if (addr == STF_PORT_EN || addr == STF_LOSSLESS_TC || addr == STF_TC_QMAP) return true;
  if (addr == STF_LL_POOL || addr == STF_HR_POOL || addr == STF_LL_FLOOR) return true;
  if (addr >= STF_XOFF_TH(0) && addr <= STF_XON_TH(STF_NUM_TC - 1)) return true;
  return addr >= STF_QMIN(0) && addr <= STF_QMIN(STF_NUM_UC_QUEUES - 1) &&
         (addr - STF_QMIN(0)) % 0x10u == 0;
}

uint32_t cfg_image(uint32_t addr) {
  if (addr == STF_PORT_EN) return get_bits(dut->o_cfg, CFG_PORT_EN, STF_NUM_PORTS);
  if (addr == STF_LOSSLESS_TC) return get_bits(dut->o_cfg, CFG_LOSSLESS_TC, STF_NUM_TC);
  if (addr == STF_LL_POOL) return get_bits(dut->o_cfg, CFG_LL_FLOOR + 2 * CNT_W, CNT_W);
  if (addr == STF_HR_POOL) return get_bits(dut->o_cfg, CFG_LL_FLOOR + CNT_W, CNT_W);
  if (addr == STF_LL_FLOOR) return get_bits(dut->o_cfg, CFG_LL_FLOOR, CNT_W);
  if (addr >= STF_XOFF_TH(0) && addr <= STF_XOFF_TH(STF_NUM_TC - 1)) {
    return get_bits(dut->o_cfg, CFG_XOFF_TH + (addr - STF_XOFF_TH(0)) / 4 * CNT_W, CNT_W);
  }
  if (addr >= STF_XON_TH(0) && addr <= STF_XON_TH(STF_NUM_TC - 1)) {
    return get_bits(dut->o_cfg, CFG_XON_TH + (addr - STF_XON_TH(0)) / 4 * CNT_W, CNT_W);
  }
  if (addr >= STF_QMIN(0) && addr <= STF_QMIN(STF_NUM_UC_QUEUES - 1)) {
    return get_bits(dut->o_cfg, CFG_QMIN + (addr - STF_QMIN(0)) / 0x10u * CNT_W, CNT_W);
  }
  uint32_t qmap = 0;
  for (int tc = 0; tc < STF_NUM_TC; tc++) {
    qmap |= get_bits(dut->o_cfg, CFG_TC_QMAP + tc * QPP_W, QPP_W) << STF_TC_QMAP_SHIFT(tc);
  }
  return qmap;
}

void check_reg(const Reg& r, const char* phase) {
  Apb a = apb(false, r.addr);
  if (a.err) fail(r.name + " PSLVERR (" + phase + ")", r.addr, 0, 1);
  if (a.data != r.cur) fail(r.name + " (" + phase + ")", r.addr, r.cur, a.data);
  if (has_cfg_image(r.addr)) {
    uint32_t got = cfg_image(r.addr);
    if (got != r.cur) fail(r.name + " in o_cfg (" + phase + ")", r.addr, r.cur, got);
  }
}

void expect(const char* name, uint32_t addr, uint32_t exp) {
  uint32_t got = rd(addr);
  if (got != exp) fail(name, addr, exp, got);
  Reg* r = find(addr);
  if (r) r->cur = got;
}

// A counter write: the high word held, then the low word sets both; a low write alone
// clears the high word (the hold returns to 0 once taken)
void test_ctr_write(Reg& r) {
  uint32_t hi = (uint32_t)rng(), lo = (uint32_t)rng();
  Apb w = apb(true, r.addr + 4, hi);
  if (w.err) fail(r.name + " PSLVERR on high write", r.addr + 4, 0, 1);
  w = apb(true, r.addr, lo);
  if (w.err) fail(r.name + " PSLVERR on low write", r.addr, 0, 1);
  expect((r.name + " low after write").c_str(), r.addr, lo);
  expect((r.name + " high after write").c_str(), r.addr + 4, hi);
  wr(r.addr, ~lo);
  expect((r.name + " low after low write").c_str(), r.addr, ~lo);
  expect((r.name + " high after low write").c_str(), r.addr + 4, 0);
  wr(r.addr, 0);
  r.cur = 0;
}

void test_rw() {
  for (auto& r : regs) {
    if (r.kind == CTR) test_ctr_write(r);
    if (r.kind == RO) {  // writes are ignored, without PSLVERR
      Apb w = apb(true, r.addr, 0xFFFFFFFFu);
      if (w.err) fail(r.name + " PSLVERR on write", r.addr, 0, 1);
      check_reg(r, "RO write");
    }
    if (r.kind != RW || r.addr == STF_LOSSLESS_TC) continue;  // test_lossless
    // no lossless TC while TC_QMAP takes any map (two lossless TCs never share a queue)
    Reg* ll = find(STF_LOSSLESS_TC);
    bool ll_cleared = r.addr == STF_TC_QMAP;
    if (ll_cleared) {
      wr(STF_LOSSLESS_TC, 0);
      ll->cur = 0;
      check_reg(*ll, "cleared for TC_QMAP");
    }
    // 1 << CNT_W: the lowest bit above a pool or threshold field, read 0 and not in use
    uint32_t pats[5] = {0xFFFFFFFFu, 0u, 1u << CNT_W, (uint32_t)rng(), (uint32_t)rng()};
    for (uint32_t p : pats) {
      wr(r.addr, p);
      r.cur = p & r.mask;
      check_reg(r, "write");
    }
    // Byte strobes: only the strobed lanes change
    wr(r.addr, 0xFFFFFFFFu);
    wr(r.addr, 0, 0x1);
    r.cur = 0xFFFFFF00u & r.mask;
    check_reg(r, "strobe 0x1");
    wr(r.addr, 0, 0xA);
    r.cur = 0x00FF0000u & r.mask;
    check_reg(r, "strobe 0xA");
    wr(r.addr, 0xFFFFFFFFu, 0x0);
    check_reg(r, "strobe 0x0");
    wr(r.addr, r.reset);
    r.cur = r.reset;
    if (ll_cleared) {
      wr(STF_LOSSLESS_TC, ll->reset);
      ll->cur = ll->reset;
      check_reg(*ll, "restored after TC_QMAP");
    }
  }
}

void settle() {
  for (int i = 0; i < 6; i++) tick();
}

// A lossless SOP request (TC lossless) d cycles before the write's first access cycle (d < 0:
// after it) on pipe p: a change of the lossless set is refused for 0 <= d < LL_WINDOW; a
// lossy TC's request never refuses it
void ll_write_with_request(int d, int p, int tc, uint32_t value, bool& err, int& waits) {
  auto request = [&](int at, int now) {
    if (at != now) return;
    dut->i_adm_req_valid = 1u << p;
    set_bits(dut->i_adm_req, p * ADM_REQ_W + ADM_REQ_TC, 3, tc);
    dut->eval();
  };
  const int decide = 0;  // cycle numbers relative to the first access cycle
  int now = -LL_WINDOW - 2;
  for (; now < -1; now++) {
    request(decide - d, now);
    tick();
  }
  dut->i_psel = 1;  // setup phase, cycle -1
  dut->i_penable = 0;
  dut->i_pwrite = 1;
  dut->i_paddr = STF_LOSSLESS_TC;
  dut->i_pwdata = value;
  dut->i_pstrb = 0xF;
  request(decide - d, now);
  dut->eval();
  tick();
  now++;
  dut->i_penable = 1;
  request(decide - d, now);
  dut->eval();
  waits = 0;
  while (!dut->o_pready && waits <= MAX_WAITS) {
    tick();
    now++;
    waits++;
    request(decide - d, now);
    dut->eval();
  }
  err = dut->o_pslverr != 0;
  tick();
  now++;
  dut->i_psel = 0;
  dut->i_penable = 0;
  dut->eval();
  for (; now < LL_WINDOW + 2; now++) {
    request(decide - d, now);
    tick();
  }
}

void test_lossless_window() {
  Reg* ll = find(STF_LOSSLESS_TC);
  for (int p = 0; p < 2; p++) {
    for (int d = -3; d <= LL_WINDOW + 1; d++) {
      for (int lossy = 0; lossy < 2; lossy++) {
        bool err;
        int waits;
        uint32_t before = ll->cur;
        uint32_t value = before ^ 0x10u;  // TC 4 in or out of the set
        int tc = lossy ? 0 : 3;  // TC 3 lossless in both sets
        bool expect_err = !lossy && d >= 0 && d < LL_WINDOW;
        ll_write_with_request(d, p, tc, value, err, waits);
        if (waits != 1) fail("LOSSLESS_TC write wait states", STF_LOSSLESS_TC, 1, waits);
        if (err != expect_err) {
          fail("LOSSLESS_TC PSLVERR, request d cycles before the decision: d=" + std::to_string(d) +
                   " pipe " + std::to_string(p) + (lossy ? " lossy" : " lossless"),
               STF_LOSSLESS_TC, expect_err, err);
        }
        if (!err) ll->cur = value & ll->mask;
        check_reg(*ll, "window");
        if (ll->cur != 0x18u) {
          wr(STF_LOSSLESS_TC, 0x18u);
          ll->cur = 0x18u;
        }
      }
    }
  }
}

// LOSSLESS_TC: more than two bits, or two lossless TCs on one queue, refused; while lossless
// cells are held, a change of the lossless set or of a lossless TC's queue is refused
// (PSLVERR, old value kept)
void test_lossless() {
  Reg* ll = find(STF_LOSSLESS_TC);
  Reg* qmap = find(STF_TC_QMAP);
  struct Case {
    uint32_t value;
    bool ok;
  };
  const Case cases[] = {{0x07u, false}, {0x81u, true}, {0xFFu, false}, {0x01u, true},
                        {0x00u, true},  {0x70u, false}, {0x18u, true}};
  for (const Case& c : cases) {
    Apb w = apb(true, STF_LOSSLESS_TC, c.value);
    if (w.err == c.ok) fail("LOSSLESS_TC PSLVERR", STF_LOSSLESS_TC, !c.ok, w.err);
    if (c.ok) ll->cur = c.value;
    check_reg(*ll, "refusal");
  }
  // Lossless cells held: LL_USED (status word 5) not 0
  const uint32_t cmask = (1u << CNT_W) - 1;
  set_bits(dut->i_adm_status, 5 * CNT_W, CNT_W, 3 & cmask);
  settle();
  Apb w = apb(true, STF_LOSSLESS_TC, 0x08u);
  if (!w.err) fail("LOSSLESS_TC change while lossless cells held", STF_LOSSLESS_TC, 1, 0);
  w = apb(true, STF_LOSSLESS_TC, 0x18u);
  if (w.err) fail("LOSSLESS_TC same value while lossless cells held", STF_LOSSLESS_TC, 0, 1);
  check_reg(*ll, "busy");
  // TC 3 is lossless: moving it is refused, moving TC 0 is not
  uint32_t moved3 = qmap->cur ^ (1u << 9);
  w = apb(true, STF_TC_QMAP, moved3);
  if (!w.err) fail("TC_QMAP moves a lossless TC while busy", STF_TC_QMAP, 1, 0);
  check_reg(*qmap, "busy");
  uint32_t moved0 = qmap->cur ^ 1u;
  w = apb(true, STF_TC_QMAP, moved0);
  if (w.err) fail("TC_QMAP moves a lossy TC while busy", STF_TC_QMAP, 0, 1);
  qmap->cur = moved0 & qmap->mask;
  check_reg(*qmap, "busy lossy");
  wr(STF_TC_QMAP, qmap->reset);
  qmap->cur = qmap->reset;
  set_bits(dut->i_adm_status, 5 * CNT_W, CNT_W, 0);
  settle();
  check_reg(*qmap, "restored");
  // Idle: two lossless TCs never share a queue, through either register
  const uint32_t q3 = (qmap->cur >> 9) & 7u;
  uint32_t share = (qmap->cur & ~(7u << 12)) | (q3 << 12);  // TC 4 onto TC 3's queue
  w = apb(true, STF_TC_QMAP, share);
  if (!w.err) fail("TC_QMAP puts lossless TC 3 and 4 on one queue", STF_TC_QMAP, 1, 0);
  check_reg(*qmap, "share refused");
  check_reg(*ll, "share refused");
  uint32_t lossy_share = (qmap->cur & ~7u) | q3;  // lossy TC 0 onto TC 3's queue
  w = apb(true, STF_TC_QMAP, lossy_share);
  if (w.err) fail("TC_QMAP puts lossy TC 0 on lossless TC 3's queue", STF_TC_QMAP, 0, 1);
  qmap->cur = lossy_share & qmap->mask;
  check_reg(*qmap, "lossy share");
  w = apb(true, STF_LOSSLESS_TC, 0x09u);  // TC 0 and 3, now on one queue
  if (!w.err) fail("LOSSLESS_TC with TC 0 and 3 on one queue", STF_LOSSLESS_TC, 1, 0);
  check_reg(*ll, "share refused");
  w = apb(true, STF_LOSSLESS_TC, 0x11u);  // TC 0 and 4, two queues
  if (w.err) fail("LOSSLESS_TC with TC 0 and 4 on two queues", STF_LOSSLESS_TC, 0, 1);
  ll->cur = 0x11u;
  check_reg(*ll, "two queues");
  wr(STF_LOSSLESS_TC, 0x18u);
  ll->cur = 0x18u;
  wr(STF_TC_QMAP, qmap->reset);
  qmap->cur = qmap->reset;
  check_reg(*ll, "restored");
  check_reg(*qmap, "restored");
  test_lossless_window();
}

// Every word address: mapped ones answer without PSLVERR with their value, window ones
// with the unit's answer and no PSLVERR (a write of each read back), the rest set PSLVERR.
void test_sweep() {
  int mapped = 0, rsv = 0, unmapped = 0;
  for (uint32_t a = 0; a < 0x10000u; a += 4) {
    Reg* r = find(a);
    uint32_t lane = rng() & 3;  // PADDR[1:0] ignored
    Apb res = apb(false, a | lane);
    if (r) {
      mapped++;
      if (res.err) fail(r->name + " PSLVERR (sweep)", a, 0, 1);
      if (res.data != r->cur) fail(r->name + " (sweep)", a, r->cur, res.data);
    } else if (in_window(a)) {
      rsv++;
      if (res.err) fail("window PSLVERR", a, 0, 1);
      if (res.data != unit_value(a)) fail("window read", a, unit_value(a), res.data);
      uint32_t strb = rng() & 0xF, value = (uint32_t)rng(), exp = 0;
      for (int i = 0; i < 4; i++) exp |= (((strb >> i) & 1) ? value : res.data) & (0xFFu << (8 * i));
      Apb w = apb(true, a | lane, value, strb);
      if (w.err) fail("window write PSLVERR", a, 0, 1);
      if (unit_regs.count(a) == 0 || unit_regs[a] != exp) fail("window write at the unit", a, exp, unit_value(a));
      res = apb(false, a);
      if (res.data != exp) fail("window read after write", a, exp, res.data);
    } else {
      unmapped++;
      if (!res.err) fail("unmapped without PSLVERR", a, 1, 0);
      Apb w = apb(true, a | lane, 0xFFFFFFFFu);
      if (!w.err) fail("unmapped write without PSLVERR", a, 1, 0);
    }
  }
  printf("sweep: %d mapped, %d window, %d unmapped\n", mapped, rsv, unmapped);
}

void fate_event(int pipe, int src, bool drop, int reason, int len) {
  int b = pipe * FATE_W;
  set_bits(dut->i_ing_evt, b, LEN_W, len);
  set_bits(dut->i_ing_evt, b + LEN_W + 1, PORT_W, src);
  set_bits(dut->i_ing_evt, b + LEN_W + 1 + PORT_W + QUEUE_W + 1, 4, reason);
  set_bits(dut->i_ing_evt, b + LEN_W + 1 + PORT_W + QUEUE_W + 5, 1, drop);
  set_bits(dut->i_ing_evt, b + FATE_W - 1, 1, 1);
}

// Transmit of a frame of queue q to its port on pipe p (tx sits above drain)
void tx_event(int pipe, int q, int port, int len) {
  int b = pipe * RD_W + DRAIN_W;
  set_bits(dut->i_rd_evt, b, LEN_W, len);
  set_bits(dut->i_rd_evt, b + LEN_W, PORT_W, port);
  set_bits(dut->i_rd_evt, b + LEN_W + PORT_W, QUEUE_W, q);
  set_bits(dut->i_rd_evt, b + TX_W - 1, 1, 1);
}

void drain_event(int pipe, int q, int src, int reason, int len) {
  int b = pipe * RD_W;
  set_bits(dut->i_rd_evt, b, LEN_W, len);
  set_bits(dut->i_rd_evt, b + LEN_W, PORT_W, src);
  set_bits(dut->i_rd_evt, b + LEN_W + PORT_W, QUEUE_W, q);
  set_bits(dut->i_rd_evt, b + LEN_W + PORT_W + QUEUE_W, 4, reason);
  set_bits(dut->i_rd_evt, b + DRAIN_W - 1, 1, 1);
}

void ecc_event(int mem, int corr, int uncorr, uint32_t addr) {
  int b = mem * ECC_W;
  set_bits(dut->i_ecc_evt, b, NODE_W, addr);
  set_bits(dut->i_ecc_evt, b + NODE_W, 4, uncorr);
  set_bits(dut->i_ecc_evt, b + NODE_W + 4, 4, corr);
}

void test_counters() {
  const int P = STF_NUM_PORTS;
  int a = 1 % P, b = (P - 1), c = P / 2;
  // Frame fates: two from port a in one cycle, then drops from a and b, then from b
  fate_event(0, a, false, 0, 64);
  fate_event(1, a, false, 0, 200);
  tick();
  fate_event(0, a, true, STF_DR_RUNT, 40);
  fate_event(1, b, true, STF_DR_RUNT, 50);
  tick();
  fate_event(1, b, true, STF_DR_DT_LIMIT, 9216);
  tick();
  // Transmits to pipe 1's last port, twice
  for (int k = 0; k < 2; k++) {
    tx_event(1, STF_QUEUE_UC(b, 0), b, 1000);
    tick();
  }
  // Drained frames from port a, one on each pipe in the same cycle, then one drained by
  // the watchdog: counted by the drain's reason
  for (int p = 0; p < 2; p++) {
    drain_event(p, STF_QUEUE_UC(p * STF_PORTS_PER_PIPE, 1), a, STF_DR_DRAIN_DISABLED, 300);
  }
  tick();
  drain_event(0, STF_QUEUE_UC(0, 3), a, STF_DR_DRAIN_WATCHDOG, 500);
  tick();
  // Multicast copy events: one bit per copy lane; lane 1's refusal is by WRED
  set_bits(dut->i_mcr_evt, MCR_FLAGS + 6, 2, 2);  // sup_src
  set_bits(dut->i_mcr_evt, MCR_FLAGS + 4, 2, 1);  // sup_dis
  set_bits(dut->i_mcr_evt, MCR_FLAGS + 2, 2, 3);  // cpy_drop
  set_bits(dut->i_mcr_evt, MCR_FLAGS, 2, 2);      // wred
  tick();
  set_bits(dut->i_mcr_evt, MCR_FLAGS + 6, 2, 1);
  tick();
  // ECC: corrected errors in NEXT, then an uncorrectable one; first address is kept
  ecc_event(STF_MEM_NEXT, 3, 0, 0x123 & ((1u << NODE_W) - 1));
  tick();
  ecc_event(STF_MEM_NEXT, 0, 1, 0x456);
  ecc_event(STF_MEM_FREE, 0, 2, 0x77);
  tick();
  // Credit overflow on three ports of the two pipes; two queue cuts
  set_bits(dut->i_sch_evt, 0, 1, 1);
  set_bits(dut->i_sch_evt, 3, 1, 1);
  set_bits(dut->i_sch_evt, STF_NUM_PORTS + 2, 1, 1);
  set_bits(dut->i_q_cut, 0, 1, 1);
  set_bits(dut->i_q_cut, STF_NUM_QUEUES - 1, 1, 1);
  tick();
  // Free-list errors: the first refused cell is logged
  set_bits(dut->i_fcm_evt, FCM_PTR, CELL_W, 0x2A5);
  set_bits(dut->i_fcm_evt, FCM_DBL_FREE, 3, 1);
  tick();
  set_bits(dut->i_fcm_evt, FCM_PTR, CELL_W, 0x011);
  set_bits(dut->i_fcm_evt, FCM_DBL_ALLOC, BANK_W + 1, 1);
  set_bits(dut->i_fcm_evt, CNT_W + 1, 1, 1);             // audit_err
  tick();
  // Two refused frees and two refused allocations in one cycle count two each
  set_bits(dut->i_fcm_evt, FCM_DBL_FREE, 3, 2);
  set_bits(dut->i_fcm_evt, FCM_DBL_ALLOC, BANK_W + 1, 2);
  tick();
  settle();

  expect("RX_FRAMES[a]", STF_RX_FRAMES(a), 3);
  expect("RX_FRAMES[b]", STF_RX_FRAMES(b), 2);
  expect("RX_FRAMES[c]", STF_RX_FRAMES(c), 0);
  expect("DROP_FRAMES[c]", STF_DROP_FRAMES(c), 0);
  expect("DROP_FRAMES[b]", STF_DROP_FRAMES(b), 2);
  expect("RX_BYTES[a]", STF_P_CNT(a, STF_P_RX_BYTES), 64 + 200 + 40);
  expect("DROP_BYTES[b]", STF_P_CNT(b, STF_P_DROP_BYTES), 50 + 9216);
  expect("DROP_BYTES[a]", STF_P_CNT(a, STF_P_DROP_BYTES), 40 + 2 * 300 + 500);
  expect("TX_BYTES[b]", STF_P_CNT(b, STF_P_TX_BYTES), 2000);
  expect("Q_TX_FRAMES", STF_Q_CNT(STF_QUEUE_UC(b, 0), STF_Q_TX_FRAMES), 2);
  expect("Q_DROP_FRAMES pipe 1", STF_Q_CNT(STF_QUEUE_UC(STF_PORTS_PER_PIPE, 1), STF_Q_DROP_FRAMES), 1);
  expect("DROP[RUNT]", STF_DROP(STF_DR_RUNT), 2);
  expect("DROP[DT_LIMIT]", STF_DROP(STF_DR_DT_LIMIT), 1);
  expect("DROP[ERROR]", STF_DROP(STF_DR_ERROR), 0);
  expect("DROP_FRAMES[a]", STF_DROP_FRAMES(a), 4);
  expect("DROP[DRAIN_DISABLED]", STF_DROP(STF_DR_DRAIN_DISABLED), 2);
  expect("DROP[DRAIN_WATCHDOG]", STF_DROP(STF_DR_DRAIN_WATCHDOG), 1);
  expect("TX_FRAMES[b]", STF_TX_FRAMES(b), 2);
  expect("TX_FRAMES[a]", STF_TX_FRAMES(a), 0);
  expect("SUP_SRC", STF_SUP_SRC, 2);
  expect("SUP_DIS", STF_SUP_DIS, 1);
  expect("CPY_DROP", STF_CPY_DROP, 2);
  expect("CPY_WRED", STF_CPY_WRED, 1);
  expect("ECC_CORR[NEXT]", STF_ECC_CORR(STF_MEM_NEXT), 3);
  expect("ECC_UNCORR[NEXT]", STF_ECC_UNCORR(STF_MEM_NEXT), 1);
  expect("ECC_ADDR[NEXT]", STF_ECC_ADDR(STF_MEM_NEXT), STF_ECC_ADDR_VALID | 0x123);
  expect("ECC_UNCORR[FREE]", STF_ECC_UNCORR(STF_MEM_FREE), 2);
  expect("ECC_ADDR[FREE]", STF_ECC_ADDR(STF_MEM_FREE), STF_ECC_ADDR_VALID | 0x77);
  expect("ECC_CORR[LINK]", STF_ECC_CORR(STF_MEM_LINK), 0);
  expect("ECC_ADDR[LINK]", STF_ECC_ADDR(STF_MEM_LINK), 0);
  expect("CREDIT_OVF", STF_CREDIT_OVF, 3);
  expect("Q_CUT", STF_Q_CUT, 2);
  expect("DBL_FREE", STF_DBL_FREE, 3);
  expect("DBL_ALLOC", STF_DBL_ALLOC, 3);
  expect("ERR_CELL", STF_ERR_CELL, STF_ERR_CELL_VALID | 0x2A5);
  expect("AUDIT_ERR", STF_AUDIT_ERR, 1);
  expect("IRQ_STATUS", STF_IRQ_STATUS,
         STF_IRQ_ECC_CORR | STF_IRQ_ECC_UNCORR | STF_IRQ_DBL_FREE | STF_IRQ_DBL_ALLOC |
             STF_IRQ_AUDIT | STF_IRQ_CREDIT_OVF | STF_IRQ_Q_CUT);
}

void test_irq() {
  if (dut->o_irq) fail("o_irq with IRQ_ENABLE 0", STF_IRQ_ENABLE, 0, 1);
  dut->i_inj_done = 1;
  dut->i_wd_evt = 3;  // storm entry and exit
  tick();
  settle();
  expect("IRQ_STATUS inj", STF_IRQ_STATUS, STF_IRQ_MASK);
  wr(STF_IRQ_STATUS, STF_IRQ_ECC_CORR | STF_IRQ_Q_CUT);  // W1C
  expect("IRQ_STATUS W1C", STF_IRQ_STATUS,
         STF_IRQ_MASK & ~(STF_IRQ_ECC_CORR | STF_IRQ_Q_CUT));
  wr(STF_IRQ_ENABLE, STF_IRQ_Q_CUT);
  settle();
  if (dut->o_irq) fail("o_irq on a cleared bit", STF_IRQ_ENABLE, 0, 1);
  wr(STF_IRQ_ENABLE, STF_IRQ_INJ_DONE);
  settle();
  if (!dut->o_irq) fail("o_irq on an enabled bit", STF_IRQ_ENABLE, 1, 0);
  wr(STF_IRQ_STATUS, STF_IRQ_MASK);
  expect("IRQ_STATUS cleared", STF_IRQ_STATUS, 0);
  settle();
  if (dut->o_irq) fail("o_irq after clear", STF_IRQ_STATUS, 0, 1);
  wr(STF_IRQ_ENABLE, 0);
}

void test_status() {
  const uint32_t cmask = (1u << CNT_W) - 1;
  uint32_t v[8];
  for (int k = 0; k < 8; k++) {
    v[k] = rng() & cmask;
    set_bits(dut->i_adm_status, k * CNT_W, CNT_W, v[k]);  // reclaim_peak first (LSB)
  }
  uint32_t free_cells = rng() & cmask;
  set_bits(dut->i_fcm_evt, 0, CNT_W, free_cells);
  for (int q = 0; q < STF_NUM_QUEUES; q++) {
    set_bits(dut->i_qdepth, q * CNT_W, CNT_W, (q * 37u + 5u) & cmask);
  }
  dut->i_fcm_init_done = 1;
  settle();
  expect("RECLAIM", STF_RECLAIM, (v[0] << 16) | v[1]);
  expect("LEAKED", STF_LEAKED, v[2]);
  expect("MC_USED", STF_MC_USED, v[3]);
  expect("HR_USED", STF_HR_USED, v[4]);
  expect("LL_USED", STF_LL_USED, v[5]);
  expect("SHARED_USED", STF_SHARED_USED, v[6]);
  expect("SHFREE", STF_SHFREE, v[7]);
  expect("FREE_CELLS", STF_FREE_CELLS, free_cells);
  for (int q = 0; q < STF_NUM_QUEUES; q++) {
    expect(idx("QDEPTH", q).c_str(), STF_QDEPTH(q), (q * 37u + 5u) & cmask);
    expect(idx("QDEPTH_WM", q).c_str(), STF_QDEPTH_WM(q), (q * 37u + 5u) & cmask);
  }
  expect("STATUS", STF_STATUS, STF_STATUS_INIT_DONE);
  if (!dut->o_init_done) fail("o_init_done", STF_STATUS, 1, 0);
}

void test_inj() {
  uint32_t v = STF_INJ_ARM | (0x81u << STF_INJ_MASK_SHIFT) | STF_MEM_INFO;
  dut->i_psel = 1;
  dut->i_penable = 0;
  dut->i_pwrite = 1;
  dut->i_paddr = STF_INJ_CTRL;
  dut->i_pwdata = v;
  dut->i_pstrb = 0xF;
  dut->eval();
  tick();
  dut->i_penable = 1;
  dut->eval();
  tick();
  dut->i_psel = 0;
  dut->i_penable = 0;
  dut->eval();
  int pulses = 0;
  for (int i = 0; i < 6; i++) {
    if (get_bits(dut->o_cfg, CFG_INJ_ARM, 1)) {
      pulses++;
      if (get_bits(dut->o_cfg, CFG_INJ_MEM, 3) != STF_MEM_INFO ||
          get_bits(dut->o_cfg, CFG_INJ_MASK, 8) != 0x81u) {
        fail("cfg inj fields with arm", STF_INJ_CTRL, v, 0);
      }
    }
    tick();
  }
  if (pulses != 1) fail("INJ_CTRL arm pulses", STF_INJ_CTRL, 1, pulses);
  expect("INJ_CTRL arm reads 0", STF_INJ_CTRL, v & STF_INJ_CTRL_MASK);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  if (const char* s = Verilated::commandArgsPlusMatch("seed=")) {
    if (*s) seed = strtoul(s + 6, nullptr, 10);
  }
  rng.seed(seed);
  dut = new Vstf_csr;
  build_table();

  dut->i_clk = 0;
  clear(dut->i_ursp);
  dut->i_rst_n = 0;
  dut->i_psel = 0;
  dut->i_penable = 0;
  dut->i_fcm_init_done = 0;
  clear(dut->i_adm_status);
  clear(dut->i_qdepth);
  clear(dut->i_fcm_evt);
  clear(dut->i_pg_p);
  clear(dut->i_pg_hr);
  clear(dut->i_pfc_xoff);
  clear(dut->i_pfc_pause);
  clear_events();
  for (int i = 0; i < 4; i++) tick();
  dut->i_rst_n = 1;
  settle();

  for (auto& r : regs) check_reg(r, "reset");
  if (dut->o_irq || dut->o_init_done) fail("o_irq / o_init_done after reset", 0, 0, 1);
  test_rw();
  test_lossless();
  test_sweep();
  test_counters();
  test_irq();
  test_status();
  test_inj();

  dut->final();
  delete dut;
  printf("%zu registers checked\n", regs.size());
  if (fails) {
    printf("TEST FAIL tb_stf_csr: %d failures\n", fails);
    return 1;
  }
  printf("TEST PASS tb_stf_csr\n");
  return 0;
}
