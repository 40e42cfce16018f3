/* Greta-SC APB register map */
#ifndef GSC_REGS_H
#define GSC_REGS_H

/* Offsets */
#define GSC_REG_ID             0x000u
#define GSC_REG_CONFIG         0x004u
#define GSC_REG_CTRL           0x008u
#define GSC_REG_STATUS         0x00cu
#define GSC_REG_IRQ_STATUS     0x010u
#define GSC_REG_IRQ_ENABLE     0x014u
#define GSC_REG_WATCHDOG       0x018u
#define GSC_REG_ERR_COUNT(n)   (0x020u + 4u * (n))
#define GSC_REG_REC_STATUS     0x040u
#define GSC_REG_REC_WORD(n)    (0x044u + 4u * (n))
#define GSC_REG_REC_POP        0x054u
#define GSC_REG_PERF_CYCLES    0x080u
#define GSC_REG_PERF_ISSUES    0x088u
#define GSC_REG_PERF_LANES     0x090u
#define GSC_REG_PERF_GANG      0x098u
#define GSC_REG_PERF_STALLS    0x0a0u
#define GSC_REG_PERF_LSPLITS   0x0a8u
#define GSC_REG_PERF_CTRL      0x0b0u
#define GSC_REG_PERF_HOLDS     0x0b8u
#define GSC_REG_PERF_MEMSTALLS 0x0c0u

/* Each counter is a low word at the offset and a high word 4 bytes above.
   Reading the low word latches the high word of the same counter. */
#define GSC_PERF_HIGH          0x004u

/* Reset values */
#define GSC_ID_VALUE           0x47534301u
#define GSC_CTRL_RESET         0x00000007u
#define GSC_IRQ_ENABLE_RESET   0x00000000u
#define GSC_WATCHDOG_RESET     4096u

/* CONFIG */
#define GSC_CONFIG_SLICES(v)   ((v) & 0xffffu)
#define GSC_CONFIG_WARPS(v)    (((v) >> 16) & 0xffffu)

/* CTRL */
#define GSC_CTRL_MERGE_EN      (1u << 0)
#define GSC_CTRL_LOADSPLIT_EN  (1u << 1)
#define GSC_CTRL_PRECISE       (1u << 2)
#define GSC_CTRL_QUIESCE       (1u << 4)
#define GSC_CTRL_LOCAL_RESET   (1u << 5)

/* STATUS */
#define GSC_STATUS_QUIESCED    (1u << 0)
#define GSC_STATUS_LOCAL_RESET (1u << 1)
#define GSC_STATUS_CORE_IDLE   (1u << 2)
#define GSC_STATUS_RESIDENT(v) (((v) >> 16) & 0x1fu)

/* IRQ_STATUS and IRQ_ENABLE */
#define GSC_IRQ_KILL           (1u << 0)
#define GSC_IRQ_FAULT          (1u << 1)
#define GSC_IRQ_WATCHDOG       (1u << 2)
#define GSC_IRQ_BARRIER        (1u << 3)
#define GSC_IRQ_LAUNCH         (1u << 4)
#define GSC_IRQ_OVERFLOW       (1u << 5)
#define GSC_IRQ_ALL            0x3fu

/* Error counters */
#define GSC_ERR_RF_CORRECTED     0
#define GSC_ERR_RF_UNCORRECTED   1
#define GSC_ERR_SMEM_CORRECTED   2
#define GSC_ERR_SMEM_UNCORRECTED 3
#define GSC_ERR_ICACHE_PARITY    4
#define GSC_ERR_L1_PARITY        5
#define GSC_ERR_AXI              6
#define GSC_ERR_OTHER            7

/* REC_STATUS */
#define GSC_REC_COUNT(v)       ((v) & 0x1fu)
#define GSC_REC_OVERFLOW(v)    (((v) >> 16) & 0xffffu)

/* REC_WORD(0) */
#define GSC_REC_RESP(v)        ((v) & 0x3u)
#define GSC_REC_SYNDROME(v)    (((v) >> 2) & 0x7fu)
#define GSC_REC_LANE(v)        (((v) >> 9) & 0x1fu)
#define GSC_REC_CTA(v)         (((v) >> 14) & 0xfu)
#define GSC_REC_WARP(v)        (((v) >> 18) & 0x7fu)
#define GSC_REC_CLASS(v)       (((v) >> 25) & 0x1fu)

/* REC_WORD(3) */
#define GSC_REC_STAMP(v)       ((v) & 0xffffu)
#define GSC_REC_IRQ            (1u << 31)

/* Record classes */
#define GSC_CLASS_RF_CORRECTED         1
#define GSC_CLASS_RF_UNCORRECTED       2
#define GSC_CLASS_SMEM_CORRECTED       3
#define GSC_CLASS_SMEM_UNCORRECTED     4
#define GSC_CLASS_ICACHE_PARITY        5
#define GSC_CLASS_L1_PARITY            6
#define GSC_CLASS_TABLE_PARITY         7
#define GSC_CLASS_AXI_READ             8
#define GSC_CLASS_AXI_WRITE            9
#define GSC_CLASS_AXI_FILL             10
#define GSC_CLASS_MISALIGNED           11
#define GSC_CLASS_SMEM_RANGE           12
#define GSC_CLASS_INVALID_OP           13
#define GSC_CLASS_WATCHDOG             14
#define GSC_CLASS_BARRIER              15
#define GSC_CLASS_LAUNCH               16
#define GSC_CLASS_RF_UNCONSUMED        17
#define GSC_CLASS_TABLE_CORRECTED      18
#define GSC_CLASS_RET_CORRECTED        19
#define GSC_CLASS_RET_UNCORRECTED      20
#define GSC_CLASS_AXI_STALL            21
#define GSC_CLASS_LINE_CORRECTED       22
#define GSC_CLASS_LINE_UNCORRECTED     23
#define GSC_CLASS_TARGET_CORRECTED     24
#define GSC_CLASS_TARGET_UNCORRECTED   25
#define GSC_CLASS_WDATA_CORRECTED      26
#define GSC_CLASS_WDATA_UNCORRECTED    27

/* Syndrome bits of a launch-error record */
#define GSC_LAUNCH_THREADS     (1u << 0)
#define GSC_LAUNCH_REGS        (1u << 1)
#define GSC_LAUNCH_GANG        (1u << 2)
#define GSC_LAUNCH_SMEM        (1u << 3)
#define GSC_LAUNCH_FIT         (1u << 4)

/* PERF_CTRL */
#define GSC_PERF_CLEAR         (1u << 0)

#endif /* GSC_REGS_H */
