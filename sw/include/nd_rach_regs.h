/* Noddy-RACH register map */

/*
 * Hand-written from the register map of the interface specification
 * (Register map). The testbench test back_header compares every value here
 * with the RTL package nd_regs_pkg.
 */

#ifndef ND_RACH_REGS_H
#define ND_RACH_REGS_H

/* Global register offsets */
#define ND_RACH_ID                0x000u
#define ND_RACH_VERSION           0x004u
#define ND_RACH_CTRL              0x008u
#define ND_RACH_GOLD_CODE         0x00Cu
#define ND_RACH_CAPACITY          0x010u
#define ND_RACH_SEARCH_CFG        0x014u
#define ND_RACH_NOISE_FLOOR       0x018u
#define ND_RACH_STATUS            0x01Cu
#define ND_RACH_ERROR             0x020u
#define ND_RACH_INT_STATUS        0x024u
#define ND_RACH_INT_ENABLE        0x028u
/*
 * A write to the three ring registers is refused with PSLVERR while DMA_ENABLE is set or a
 * burst is in flight (AW or a W beat presented, response not yet taken or its OKAY report not
 * yet passed by RING_WR). Clear DMA_ENABLE and retry the write until it is accepted.
 */
#define ND_RACH_RING_BASE_LO      0x030u
#define ND_RACH_RING_BASE_HI      0x034u
#define ND_RACH_RING_SIZE         0x038u
#define ND_RACH_RING_WR           0x03Cu
#define ND_RACH_RING_RD           0x040u
#define ND_RACH_COAL_COUNT        0x044u
#define ND_RACH_COAL_TIMER        0x048u
/* Reports that RING_WR has passed. A report written again after an error counts once. */
#define ND_RACH_REPORTS           0x04Cu
#define ND_RACH_REPORT_DROPS      0x050u

/* Pair order counters, pair k of carriers 2k and 2k+1 */
#define ND_RACH_NUM_PAIRS         8u
#define ND_RACH_PAIR_ORDER_BASE   0x060u
#define ND_RACH_PAIR_ORDER(k)     (ND_RACH_PAIR_ORDER_BASE + 4u * (unsigned)(k))

/* Carrier blocks */
#define ND_RACH_NUM_CARRIERS      16u
#define ND_RACH_CARRIER_BASE      0x100u
#define ND_RACH_CARRIER_STRIDE    0x040u
#define ND_RACH_CARRIER(c)        (ND_RACH_CARRIER_BASE + ND_RACH_CARRIER_STRIDE * (unsigned)(c))

/* Carrier register offsets within a block */
#define ND_RACH_C_CFG0            0x00u
#define ND_RACH_C_CFG1            0x04u
#define ND_RACH_C_CFG2            0x08u
#define ND_RACH_C_COMMIT          0x0Cu
#define ND_RACH_C_STATUS          0x10u
#define ND_RACH_C_NOISE           0x14u
#define ND_RACH_C_GAIN            0x18u
#define ND_RACH_C_ACTIVE_CFG0     0x1Cu
#define ND_RACH_C_DETECTS         0x20u
#define ND_RACH_C_MDPS            0x24u
#define ND_RACH_C_REJECTS         0x28u
#define ND_RACH_C_DROPPED_HYPS    0x2Cu
#define ND_RACH_C_DROPPED_CANDS   0x30u
#define ND_RACH_C_DISCARDS        0x34u
#define ND_RACH_C_OVERFLOWS       0x38u
#define ND_RACH_C_CFG3            0x3Cu

/* Fixed and reset values */
#define ND_RACH_ID_VALUE          0x4E445241u
#define ND_RACH_VERSION_VALUE     0x00010100u
#define ND_RACH_GOLD_CODE_RESET   0x0001u
#define ND_RACH_CAPACITY_RESET    332u
#define ND_RACH_SEARCH_CFG_RESET  0x00044030u
#define ND_RACH_NOISE_FLOOR_RESET 1u
#define ND_RACH_RING_SIZE_RESET   16u
#define ND_RACH_COAL_COUNT_RESET  1u
#define ND_RACH_CFG0_RESET        0x00001400u
#define ND_RACH_CFG1_RESET        0x00503030u
#define ND_RACH_CFG2_RESET        0x00001000u
#define ND_RACH_CFG3_RESET        0x00000030u

/* CTRL */
#define ND_RACH_CTRL_ENABLE       (1u << 0)
#define ND_RACH_CTRL_DMA_ENABLE   (1u << 1)

/* GOLD_CODE */
#define ND_RACH_GOLD_CODE_MASK    0x1FFFu

/* SEARCH_CFG */
#define ND_RACH_SEARCH_EXCLUSION_SHIFT   0u
#define ND_RACH_SEARCH_EXCLUSION_MASK    (0xFFu << 0)
#define ND_RACH_SEARCH_EXCLUSION_MIN     0x30u
#define ND_RACH_SEARCH_SIDELOBE_SHIFT    8u
#define ND_RACH_SEARCH_SIDELOBE_MASK     (0xFFu << 8)
#define ND_RACH_SEARCH_NOISE_SHIFT_SHIFT 16u
#define ND_RACH_SEARCH_NOISE_SHIFT_MASK  (0x7u << 16)

/* STATUS */
#define ND_RACH_STATUS_TABLE_BUILDING    (1u << 0)
#define ND_RACH_STATUS_DMA_HALTED        (1u << 1)
#define ND_RACH_STATUS_ADMISSION_BUSY    (1u << 2)

/* ERROR, write one to clear */
#define ND_RACH_ERROR_ADMISSION   (1u << 0)
#define ND_RACH_ERROR_AXI         (1u << 1)
#define ND_RACH_ERROR_CONFIG      (1u << 2)
#define ND_RACH_ERROR_PAIR_ORDER  (1u << 3)

/* INT_STATUS and INT_ENABLE */
#define ND_RACH_INT_COUNT         (1u << 0)
#define ND_RACH_INT_TIMER         (1u << 1)
#define ND_RACH_INT_ERROR         (1u << 2)
#define ND_RACH_INT_DROP          (1u << 3)

/* CFG0 */
#define ND_RACH_CFG0_ENABLE       (1u << 0)
#define ND_RACH_CFG0_RATE_SHIFT   1u
#define ND_RACH_CFG0_RATE_MASK    (0x3u << 1)
#define ND_RACH_CFG0_NW_SHIFT     3u
#define ND_RACH_CFG0_NW_MASK      (0x3u << 3)
#define ND_RACH_CFG0_M_SHIFT      5u
#define ND_RACH_CFG0_M_MASK       (0x3u << 5)
#define ND_RACH_CFG0_R_SHIFT      7u
#define ND_RACH_CFG0_R_MASK       (0x1Fu << 7)
#define ND_RACH_CFG0_NMD_SHIFT    12u
#define ND_RACH_CFG0_NMD_MASK     (0xFu << 12)
#define ND_RACH_CFG0_PAIR         (1u << 16)

/* CFG0 codes */
#define ND_RACH_RATE_1M28         0u
#define ND_RACH_RATE_2M56         1u
#define ND_RACH_RATE_5M12         2u
#define ND_RACH_NW_1024           0u
#define ND_RACH_NW_2048           1u
#define ND_RACH_NW_4096           2u
#define ND_RACH_M_128             0u
#define ND_RACH_M_256             1u
#define ND_RACH_M_512             2u

/* CFG1 */
#define ND_RACH_CFG1_XI_CPRE_SHIFT    0u
#define ND_RACH_CFG1_XI_CPRE_MASK     (0xFFu << 0)
#define ND_RACH_CFG1_XI_CUW_SHIFT     8u
#define ND_RACH_CFG1_XI_CUW_MASK      (0xFFu << 8)
#define ND_RACH_CFG1_AGC_TARGET_SHIFT 16u
#define ND_RACH_CFG1_AGC_TARGET_MASK  (0xFFu << 16)
#define ND_RACH_CFG1_AGC_FREEZE       (1u << 24)

/* CFG2 */
#define ND_RACH_CFG2_GAIN_INIT_SHIFT  0u
#define ND_RACH_CFG2_GAIN_INIT_MASK   (0xFFFFu << 0)
#define ND_RACH_CFG2_OFFSET_SHIFT     16u
#define ND_RACH_CFG2_OFFSET_MASK      (0xFFFu << 16)

/* CFG3 */
#define ND_RACH_CFG3_XI_VER_SHIFT     0u
#define ND_RACH_CFG3_XI_VER_MASK      (0xFFu << 0)
#define ND_RACH_CFG3_NEARFAR_SHIFT    16u
#define ND_RACH_CFG3_NEARFAR_MASK     (0xFFFu << 16)

/* COMMIT */
#define ND_RACH_COMMIT_GO         (1u << 0)

/* Carrier STATUS */
#define ND_RACH_C_STATUS_ACTIVE       (1u << 0)
#define ND_RACH_C_STATUS_PENDING      (1u << 1)
#define ND_RACH_C_STATUS_NOISE_VALID  (1u << 2)

/* Report layout, eight little-endian 32-bit words */
#define ND_RACH_REPORT_BYTES          32u
#define ND_RACH_REPORT_W0_SEQ_MASK    0x0000FFFFu
#define ND_RACH_REPORT_W0_CARRIER_SHIFT 16u
#define ND_RACH_REPORT_W0_SIG_SHIFT   20u
#define ND_RACH_REPORT_W0_ENDING_SHIFT 24u
#define ND_RACH_REPORT_ENDING_PTI     1u
#define ND_RACH_REPORT_ENDING_MDP     2u
#define ND_RACH_REPORT_W0_PAIR        (1u << 26)
#define ND_RACH_REPORT_W1_SLOT_MASK   0x0000FFFFu
#define ND_RACH_REPORT_W1_TIMING_SHIFT 16u
#define ND_RACH_REPORT_W2_FREQ_MASK   0x0000FFFFu
#define ND_RACH_REPORT_W2_PW_SHIFT    16u
#define ND_RACH_REPORT_W2_MD_SHIFT    21u
#define ND_RACH_REPORT_W2_M_SHIFT     26u
#define ND_RACH_REPORT_W6_POS_MASK    0x00001FFFu

#endif /* ND_RACH_REGS_H */
