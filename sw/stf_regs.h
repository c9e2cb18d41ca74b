/* Stonefish-TM register map for software: offsets, fields, reset values
 * (interface specification, "Register map"). Build parameters default to the default
 * build; define STF_PORTS_PER_PIPE, STF_NUM_CELLS, STF_QUEUES_PER_PORT, STF_NUM_BANKS for others. */
#ifndef STF_REGS_H
#define STF_REGS_H

/* ---- Build parameters ---------------------------------------------------- */
#ifndef STF_PORTS_PER_PIPE
#define STF_PORTS_PER_PIPE 8
#endif
#ifndef STF_NUM_CELLS
#define STF_NUM_CELLS 16384
#endif
#ifndef STF_QUEUES_PER_PORT
#define STF_QUEUES_PER_PORT 8
#endif
#ifndef STF_NUM_BANKS
#define STF_NUM_BANKS 8
#endif

#define STF_NUM_PIPES       2
#define STF_NUM_PORTS       (STF_NUM_PIPES * STF_PORTS_PER_PIPE)
#define STF_NUM_TC          8
#define STF_NUM_UC_QUEUES   (STF_NUM_PORTS * STF_QUEUES_PER_PORT)
#define STF_NUM_MC_QUEUES   (STF_NUM_PORTS * 2)
#define STF_NUM_QUEUES      (STF_NUM_UC_QUEUES + STF_NUM_MC_QUEUES)
#define STF_CAL_SLOTS       (2 * STF_PORTS_PER_PIPE)
#define STF_NUM_DROP_REASONS 14
#define STF_NUM_ECC_MEMS    4

/* log2 of a power of two up to 2^16, as a constant expression */
#define STF_LOG2(x) \
  ((x) >= 65536 ? 16 : (x) >= 32768 ? 15 : (x) >= 16384 ? 14 : (x) >= 8192 ? 13 : \
   (x) >= 4096 ? 12 : (x) >= 2048 ? 11 : (x) >= 1024 ? 10 : (x) >= 512 ? 9 : \
   (x) >= 256 ? 8 : (x) >= 128 ? 7 : (x) >= 64 ? 6 : (x) >= 32 ? 5 : \
   (x) >= 16 ? 4 : (x) >= 8 ? 3 : (x) >= 4 ? 2 : (x) >= 2 ? 1 : 0)

#define STF_QUEUE_UC(port, sel) ((port) * STF_QUEUES_PER_PORT + (sel))
#define STF_QUEUE_MC(port, sel) (STF_NUM_UC_QUEUES + (port) * 2 + (sel))

/* ---- System -------------------------------------------------------------- */
#define STF_ID                  0x0000u
#define STF_ID_RESET            0x53544D01u
#define STF_ID_TAG_SHIFT        8           /* [31:8] 0x53544D, "STM" */
#define STF_ID_MAJOR_SHIFT      4           /* [7:4] major version */
#define STF_ID_MINOR_SHIFT      0           /* [3:0] minor version: 0x01 is 0.1 */

#define STF_BUILD               0x0004u
#define STF_BUILD_LOG2_PPP_SHIFT 0
#define STF_BUILD_QPP_SHIFT     4
#define STF_BUILD_NB_SHIFT      8
#define STF_BUILD_LOG2_NC_SHIFT 12
#define STF_BUILD_PIPES_SHIFT   17
#define STF_BUILD_RESET                                              \
  (((unsigned)STF_LOG2(STF_PORTS_PER_PIPE) << STF_BUILD_LOG2_PPP_SHIFT) | \
   ((unsigned)STF_QUEUES_PER_PORT << STF_BUILD_QPP_SHIFT) |               \
   ((unsigned)STF_NUM_BANKS << STF_BUILD_NB_SHIFT) |                      \
   ((unsigned)STF_LOG2(STF_NUM_CELLS) << STF_BUILD_LOG2_NC_SHIFT) |       \
   ((unsigned)STF_NUM_PIPES << STF_BUILD_PIPES_SHIFT))

#define STF_CTRL                0x0008u
#define STF_CTRL_IG_EN(pipe)    (1u << (pipe))
#define STF_CTRL_MASK           0x00000003u
#define STF_CTRL_RESET          0x00000003u

#define STF_STATUS              0x000Cu
#define STF_STATUS_INIT_DONE    (1u << 0)
#define STF_STATUS_RESET        0x00000000u

/* IRQ_STATUS (W1C) and IRQ_ENABLE bits */
#define STF_IRQ_STATUS          0x0010u
#define STF_IRQ_ENABLE          0x0014u
#define STF_IRQ_ECC_CORR        (1u << 0)
#define STF_IRQ_ECC_UNCORR      (1u << 1)
#define STF_IRQ_DBL_FREE        (1u << 2)
#define STF_IRQ_DBL_ALLOC       (1u << 3)
#define STF_IRQ_AUDIT           (1u << 4)
#define STF_IRQ_CREDIT_OVF      (1u << 5)
#define STF_IRQ_Q_CUT           (1u << 6)
#define STF_IRQ_INJ_DONE        (1u << 7)
#define STF_IRQ_WD_ENTRY        (1u << 8)
#define STF_IRQ_WD_EXIT         (1u << 9)
#define STF_IRQ_MASK            0x000003FFu
#define STF_IRQ_RESET           0x00000000u

#define STF_PORT_EN             0x0018u
#define STF_PORT_EN_MASK        ((1u << STF_NUM_PORTS) - 1u)
#define STF_PORT_EN_RESET       STF_PORT_EN_MASK

#define STF_LOSSLESS_TC         0x001Cu
#define STF_LOSSLESS_TC_MASK    0x000000FFu
#define STF_LOSSLESS_TC_RESET   0x00000018u  /* TC 3 and 4 */

/* TC_QMAP: 3-bit field per TC, low log2(QPP) bits stored */
#define STF_TC_QMAP             0x0020u
#define STF_TC_QMAP_SHIFT(tc)   (3 * (tc))
#define STF_TC_QMAP_FIELD       ((1u << STF_LOG2(STF_QUEUES_PER_PORT)) - 1u)
#define STF_TC_QMAP_MASK                                                     \
  (STF_TC_QMAP_FIELD * (1u | 1u << 3 | 1u << 6 | 1u << 9 | 1u << 12 | 1u << 15 | \
                        1u << 18 | 1u << 21))
#define STF_TC_QMAP_DEF(tc)     ((unsigned)((tc) * STF_QUEUES_PER_PORT / 8))
#define STF_TC_QMAP_RESET                                                      \
  (STF_TC_QMAP_DEF(0) << 0 | STF_TC_QMAP_DEF(1) << 3 | STF_TC_QMAP_DEF(2) << 6 | \
   STF_TC_QMAP_DEF(3) << 9 | STF_TC_QMAP_DEF(4) << 12 | STF_TC_QMAP_DEF(5) << 15 | \
   STF_TC_QMAP_DEF(6) << 18 | STF_TC_QMAP_DEF(7) << 21)

#define STF_TC_MCQMAP           0x0024u
#define STF_TC_MCQMAP_MASK      0x000000FFu
#define STF_TC_MCQMAP_RESET     0x000000F0u  /* TC >= 4 to multicast queue 1 */

/* ALPHA fields: signed log2(alpha), -6 .. 3, two's complement in 4 bits; codes below -6
 * act as -6, above 3 as 3 */
#define STF_ALPHA_MC            0x0028u
#define STF_ALPHA_MASK          0x0000000Fu
#define STF_ALPHA_MC_RESET      0x00000000u

#define STF_HR_LIMIT            0x002Cu
#define STF_HR_LIMIT_MASK       0x000001FFu
#define STF_HR_LIMIT_RESET      193u

/* Pool, threshold and depth fields: log2(NC) + 1 bits; bits above read 0, not stored */
#define STF_CELLS_MASK          ((2u << STF_LOG2(STF_NUM_CELLS)) - 1u)

#define STF_LL_POOL             0x0030u
#define STF_LL_POOL_RESET       ((unsigned)(STF_NUM_CELLS / 8))
#define STF_HR_POOL             0x0034u
#define STF_HR_POOL_FULL        ((unsigned)(STF_NUM_PORTS * 2 * 193))
#define STF_HR_POOL_CAP         ((unsigned)(2 * STF_NUM_CELLS / 5))
#define STF_HR_POOL_RESET                                                   \
  (STF_HR_POOL_FULL < STF_HR_POOL_CAP ? STF_HR_POOL_FULL : STF_HR_POOL_CAP)
#define STF_LL_FLOOR            0x0038u
#define STF_LL_FLOOR_RESET      (STF_LL_POOL_RESET / 8)

#define STF_XOFF_TH(g)          (0x0040u + 4u * (g))
#define STF_XOFF_TH_RESET       (STF_LL_POOL_RESET / 16)
#define STF_XON_TH(g)           (0x0060u + 4u * (g))
#define STF_XON_TH_RESET        (STF_XOFF_TH_RESET / 2)

/* Accounting status: SHFREE to MC_USED in STF_CELLS_MASK; FREE_CELLS, LEAKED [15:0] */
#define STF_SHFREE              0x0080u
#define STF_SHARED_USED         0x0084u
#define STF_LL_USED             0x0088u
#define STF_HR_USED             0x008Cu
#define STF_MC_USED             0x0090u
#define STF_FREE_CELLS          0x0094u
#define STF_LEAKED              0x0098u  /* cells lost to memory errors, accounting out */
#define STF_RECLAIM             0x009Cu  /* [15:0] released mc cells not yet freed, [31:16] peak */

/* Error injector: arm flips MASK in the next write to memory MEM */
#define STF_INJ_CTRL            0x00A0u
#define STF_INJ_MEM_SHIFT       0
#define STF_INJ_MEM_FIELD       0x00000007u
#define STF_INJ_MASK_SHIFT      8
#define STF_INJ_MASK_FIELD      0x0000FF00u
#define STF_INJ_ARM             (1u << 31)   /* reads 0 */
#define STF_INJ_CTRL_MASK       (STF_INJ_MEM_FIELD | STF_INJ_MASK_FIELD)
#define STF_INJ_CTRL_RESET      0x00000000u
#define STF_MEM_LINK            0u
#define STF_MEM_NEXT            1u
#define STF_MEM_INFO            2u
#define STF_MEM_FREE            3u

/* ---- Calendar and credits ------------------------------------------------ */
#define STF_CAL(pipe, slot)     (0x0100u + 0x40u * (pipe) + 4u * (slot))
#define STF_CAL_MASK            ((unsigned)STF_PORTS_PER_PIPE - 1u)
#define STF_CAL_RESET(slot)     ((unsigned)((slot) % STF_PORTS_PER_PIPE))

#define STF_CREDIT_INIT(port)   (0x0200u + 4u * (port))
#define STF_CREDIT_INIT_MASK    0x000000FFu
#define STF_CREDIT_INIT_RESET   8u

/* ---- Per queue ----------------------------------------------------------- */
#define STF_QCFG(q)             (0x1000u + 0x10u * (q))
#define STF_QCFG_ALPHA_SHIFT    0
#define STF_QCFG_ALPHA_FIELD    0x0000000Fu
#define STF_QCFG_SP             (1u << 4)
#define STF_QCFG_MASK           0x0000001Fu  /* bit 5 (ECN enable) removed: WRED_CTL */
#define STF_QCFG_RESET          0x00000000u

#define STF_QMIN(q)             (0x1004u + 0x10u * (q))
#define STF_QMIN_MASK(q)        ((q) < STF_NUM_UC_QUEUES ? STF_CELLS_MASK : 0u)
/* 0 for a queue fed only by lossless TCs under the reset maps (TC 3 and 4 lossless,
 * TC_QMAP tc x QPP / 8): queues 3 and 4 of each port at QPP 8; none at QPP 4 */
#define STF_QMIN_LL_ONLY(q)     \
  (STF_QUEUES_PER_PORT == 8 && ((q) % 8 == 3 || (q) % 8 == 4))
#define STF_QMIN_RESET(q)       \
  ((q) < STF_NUM_UC_QUEUES && !STF_QMIN_LL_ONLY(q) ? 8u : 0u)

#define STF_QUANTUM(q)          (0x1008u + 0x10u * (q))
#define STF_QUANTUM_MASK        0x0000FFFFu
#define STF_QUANTUM_RESET       9216u

#define STF_QDEPTH(q)           (0x2000u + 4u * (q))  /* U[q], STF_CELLS_MASK */

/* ---- Counters: low words of the 64-bit counters (Statistics), 3 wait states --- */
#define STF_RX_FRAMES(port)     (0x3000u + 0x10u * (port))
#define STF_TX_FRAMES(port)     (0x3004u + 0x10u * (port))
#define STF_DROP_FRAMES(port)   (0x3008u + 0x10u * (port))
#define STF_DROP(reason)        (0x3200u + 4u * (reason))

/* Drop reason codes */
#define STF_DR_BAD_SIDEBAND     1u
#define STF_DR_PORT_DISABLED    2u
#define STF_DR_WATCHDOG         3u
#define STF_DR_HEADROOM         4u
#define STF_DR_DT_LIMIT         5u
#define STF_DR_WRED             6u
#define STF_DR_NO_CELL          7u
#define STF_DR_MC_FULL          8u
#define STF_DR_GIANT            9u
#define STF_DR_RUNT             10u
#define STF_DR_ERROR            11u
#define STF_DR_DRAIN_WATCHDOG   12u
#define STF_DR_DRAIN_DISABLED   13u

#define STF_ECC_CORR(mem)       (0x3300u + 8u * (mem))
#define STF_ECC_UNCORR(mem)     (0x3304u + 8u * (mem))
#define STF_ECC_ADDR(mem)       (0x3320u + 4u * (mem))
#define STF_ECC_ADDR_WORD       0x7FFFFFFFu
#define STF_ECC_ADDR_VALID      (1u << 31)

#define STF_DBL_FREE            0x3340u
#define STF_DBL_ALLOC           0x3344u
#define STF_ERR_CELL            0x3348u
#define STF_ERR_CELL_PTR        0x0000FFFFu
#define STF_ERR_CELL_VALID      (1u << 31)
#define STF_AUDIT_ERR           0x334Cu
#define STF_SUP_SRC             0x3350u
#define STF_SUP_DIS             0x3354u
#define STF_CPY_DROP            0x3358u
#define STF_CREDIT_OVF          0x335Cu
#define STF_Q_CUT               0x3360u
#define STF_CPY_WRED            0x3364u      /* copies refused by WRED, also in CPY_DROP */

/* ---- Register windows kept by units (stf_cng, stf_sch) ----------------------
 * An address of the stf_cng or stf_sch windows that the unit does not map reads 0
 * without PSLVERR. */
#define STF_WIN_LFSR_BASE       0x00B0u
#define STF_WIN_LFSR_END        0x00BFu
#define STF_WIN_PFC_WD_BASE     0x0400u
#define STF_WIN_PFC_WD_END      0x04FFu
#define STF_WIN_SHAPER_BASE     0x4000u
#define STF_WIN_SHAPER_END      0x4FFFu
#define STF_WIN_WRED_BASE       0x5000u
#define STF_WIN_WRED_END        0x5FFFu
#define STF_WIN_STATS_BASE      0x6000u
#define STF_WIN_STATS_END       0xFFFFu

/* ---- Shapers (stf_sch) ------------------------------------------------------ */
/* Token buckets per queue and port (interface specification, "Shapers"). RATE is in
 * 2^-19 byte a cycle at 425 MHz: STF_SHP_RATE_FROM_BPS(25000000000ull) = 0x3AD2D3.
 * RATE 0 is unlimited: a rate below 3.3 kb/s rounds to it, write 1 instead. */
#define STF_SHP_CLOCK_HZ        425000000ull
#define STF_SHP_RATE_FROM_BPS(bps) \
  ((unsigned)((((unsigned long long)(bps)) * 65536ull + STF_SHP_CLOCK_HZ / 2) / STF_SHP_CLOCK_HZ))
#define STF_SHP_RATE_MASK       0x003FFFFFu
#define STF_SHP_RATE_UNLIMITED  0x00000000u
#define STF_SHP_BURST_MASK      0x0003FFFFu
#define STF_SHP_BURST_RESET     16384u

#define STF_SHP_RATE(q)         (0x4000u + 0x10u * (q))
#define STF_SHP_RATE_RESET      STF_SHP_RATE_UNLIMITED
#define STF_SHP_BURST(q)        (0x4004u + 0x10u * (q))
#define STF_SHP_TOKENS(q)       (0x4008u + 0x10u * (q))   /* RO, signed whole bytes */
#define STF_SHP_PRATE(g)        (0x4C00u + 0x10u * (g))
#define STF_SHP_PBURST(g)       (0x4C04u + 0x10u * (g))
#define STF_SHP_PTOKENS(g)      (0x4C08u + 0x10u * (g))   /* RO, signed whole bytes */
#define STF_SHP_OVERHEAD        0x4F00u                   /* bytes per frame */
#define STF_SHP_OVERHEAD_MASK   0x000000FFu
#define STF_SHP_OVERHEAD_RESET  20u


/* ---- WRED and ECN (stf_cng) ------------------------------------------------- */
/* Eight profiles p, shared by the queues; STF_WRED_PROF(q) selects queue q's profile.
 * Replaces ECN_TH (0x100C + 0x10q) and QCFG bit 5: ECN marking at th is a profile with
 * WRED_MIN = WRED_MAX = th, WRED_CTL = STF_WRED_CTL_ECN_EN. */
#define STF_WRED_PROFILES       8u
#define STF_WRED_TH_MASK        STF_CELLS_MASK
#define STF_WRED_MIN(p)         (0x5000u + 0x10u * (p))
#define STF_WRED_MIN_RESET      STF_WRED_TH_MASK
#define STF_WRED_MAX(p)         (0x5004u + 0x10u * (p))
#define STF_WRED_MAX_RESET      STF_WRED_TH_MASK
#define STF_WRED_CTL(p)         (0x5008u + 0x10u * (p))
#define STF_WRED_CTL_SLOPE_SHIFT 0
#define STF_WRED_CTL_SLOPE_FIELD 0x0000000Fu  /* hit when LFSR < (U - MIN) << SLOPE */
#define STF_WRED_CTL_WRED_EN    (1u << 4)
#define STF_WRED_CTL_ECN_EN     (1u << 5)    /* a hit marks instead of dropping */
#define STF_WRED_CTL_MASK       0x0000003Fu
#define STF_WRED_CTL_RESET      0x00000000u
#define STF_WRED_PROF(q)        (0x5800u + 4u * (q))  /* profile of queue q */
#define STF_WRED_PROF_MASK      0x00000007u
#define STF_WRED_PROF_RESET     0x00000000u

/* LFSR of evaluation point k: 0/1 SOP of pipe 0/1, 2/3 copy lanes. Reads the state
 * (the next compared value); a write loads it, 0 loads 1. */
#define STF_NUM_CNG_POINTS      4
#define STF_LFSR_SEED(k)        (0x00B0u + 4u * (k))
#define STF_LFSR_SEED_MASK      0x0000FFFFu
#define STF_LFSR_SEED_RESET(k)  (0xACE1u + (k))

/* ---- PFC watchdog (stf_cng) ------------------------------------------------- */
#define STF_WD_CTRL             0x0400u
#define STF_WD_CTRL_ENABLE      (1u << 0)
#define STF_WD_CTRL_MASK        0x00000001u
#define STF_WD_CTRL_RESET       0x00000000u
#define STF_WD_TICK             0x0404u   /* cycles per tick; 0 acts as 1 */
#define STF_WD_DETECT           0x0408u   /* ticks paused to enter storm; 0 acts as 1 */
#define STF_WD_RESTORE          0x040Cu   /* ticks of clear pause to leave; 0 acts as 1 */
#define STF_WD_TIME_MASK        0x0000FFFFu
#define STF_WD_TICK_RESET       42500u    /* 100 us at 425 MHz */
#define STF_WD_DETECT_RESET     2000u     /* 200 ms */
#define STF_WD_RESTORE_RESET    2000u
/* Bit j of word k: unicast queue 32k + j in storm */
#define STF_WD_STORM(k)         (0x0410u + 4u * (k))
#define STF_WD_STORM_WORDS      ((STF_NUM_UC_QUEUES + 31) / 32)
#define STF_WD_ENTRIES          0x0420u
#define STF_WD_EXITS            0x0424u

/* ---- Statistics (stf_csr) --------------------------------------------------- *
 * 64-bit counters: low word at +0, high at +4. A low-word read latches the high word;
 * a high-word read returns the latch. Write (preload or clear): write the high word (held),
 * then the low word, which sets both at once; a low write alone sets the high word to 0.
 * PSTRB is ignored. The 0x3xxx aliases are read-only. Reads and low-word writes wait
 * STF_STATS_MIN_WAIT cycles or more (PREADY). */
#define STF_Q_CNT(q, k)         (0x6000u + 0x40u * (q) + 8u * (k))
#define STF_Q_ENQ_FRAMES        0u
#define STF_Q_ENQ_BYTES         1u
#define STF_Q_TX_FRAMES         2u
#define STF_Q_TX_BYTES          3u
#define STF_Q_DROP_FRAMES       4u
#define STF_Q_DROP_BYTES        5u
#define STF_Q_ECN_FRAMES        6u
#define STF_Q_CNT_FIELDS        8u   /* k = 7 reads 0 */

#define STF_P_CNT(port, k)      (0x9000u + 0x40u * (port) + 8u * (k))
#define STF_P_RX_FRAMES         0u
#define STF_P_RX_BYTES          1u
#define STF_P_TX_FRAMES         2u
#define STF_P_TX_BYTES          3u
#define STF_P_DROP_FRAMES       4u
#define STF_P_DROP_BYTES        5u
#define STF_P_CNT_FIELDS        8u   /* k = 6, 7 read 0 */

#define STF_DROP64(reason)      (0x9400u + 8u * (reason))
#define STF_ECC_CORR64(mem)     (0x9480u + 8u * (mem))
#define STF_ECC_UNCORR64(mem)   (0x94A0u + 8u * (mem))
#define STF_DBL_FREE64          0x94C0u
#define STF_DBL_ALLOC64         0x94C8u
#define STF_AUDIT_ERR64         0x94D0u
#define STF_SUP_SRC64           0x94D8u
#define STF_SUP_DIS64           0x94E0u
#define STF_CPY_DROP64          0x94E8u
#define STF_CREDIT_OVF64        0x94F0u
#define STF_Q_CUT64             0x94F8u
#define STF_CPY_WRED64          0x9470u      /* index 14 of the DROP64 window */

#define STF_PG_CELLS(port, tc)  (0x9800u + 0x40u * (port) + 4u * (tc))
#define STF_PG_CELLS_P_SHIFT    0
#define STF_PG_CELLS_HR_SHIFT   16
#define STF_PG_HR_WM(port, tc)  (0x9820u + 0x40u * (port) + 4u * (tc))
#define STF_PG_HR_WM_FIELD      0x0000FFFFu
#define STF_PG_XOFF             (1u << 31)
#define STF_QDEPTH_WM(q)        (0x9C00u + 4u * (q))   /* write clears */

#define STF_XOFF_CNT(port, tc)  (0xA000u + 0x80u * (port) + 8u * (tc))
#define STF_PAUSE_CNT(port, tc) (0xA040u + 0x80u * (port) + 8u * (tc))

#define STF_STATS_MIN_WAIT      4u

#endif /* STF_REGS_H */
