#ifndef HOH_OFDMRX_REGS_H
#define HOH_OFDMRX_REGS_H

#include <stdint.h>

/* regions */
#define HOH_GLOBAL_BASE              0x00000u
#define HOH_CARRIER_BASE(c)          (0x01000u + 0x1000u * (uint32_t)(c))
#define HOH_CELL_BASE(cell)          (0x04000u + 0x40u * (uint32_t)(cell))
#define HOH_SSS_CAND_BASE            0x08000u
#define HOH_SSS_CAND(index)          (HOH_SSS_CAND_BASE + 8u * (uint32_t)(index))
#define HOH_ROOT_SIGN_BASE           0x09000u
#define HOH_ROOT_SIGN(n2)            (HOH_ROOT_SIGN_BASE + 8u * (uint32_t)(n2))
#define HOH_PILOT_BASE(cell)         (0x10000u + 0x1000u * (uint32_t)(cell))
#define HOH_PILOT_WORD(cell, word)   (HOH_PILOT_BASE(cell) + 4u * (uint32_t)(word))

#define HOH_CELL(carrier, entry)     (8u * (uint32_t)(carrier) + (uint32_t)(entry))
#define HOH_NUM_CELLS_MAX            16u
#define HOH_SSS_CANDIDATES           336u
#define HOH_PILOT_WORDS              1000u

/* pilot m of port p, reference symbol r, slot s: bit q and q + 1 of the table */
#define HOH_PILOT_BIT(s, r, p, m)    (400u * (4u * (uint32_t)(s) + 2u * (uint32_t)(r) + (uint32_t)(p)) + 2u * (uint32_t)(m))

/* global registers */
#define HOH_VERSION                  0x000u
#define HOH_BUILD                    0x004u
#define HOH_STATUS                   0x008u
#define HOH_CTRL                     0x010u
#define HOH_IRQ_STATUS               0x020u
#define HOH_IRQ_ENABLE               0x024u
#define HOH_IRQ_RAW                  0x028u
#define HOH_CELL_PENDING_MAP         0x030u
#define HOH_CELL_LOST_MAP            0x034u
#define HOH_FFT_WINDOW               0x040u
#define HOH_FFT_BUSY                 0x044u
#define HOH_FFT_BUSY_PEAK            0x048u
#define HOH_FFT_WINDOWS              0x04Cu
#define HOH_SEQ_NEXT                 0x050u
#define HOH_CP_CFG                   0x060u
#define HOH_RING_BASE_LO             0x100u
#define HOH_RING_BASE_HI             0x104u
#define HOH_RING_SIZE                0x108u
#define HOH_RING_WR                  0x10Cu
#define HOH_RING_RD                  0x110u
#define HOH_RING_CTRL                0x114u
#define HOH_RING_STATUS              0x118u
#define HOH_RING_CLEAR               0x11Cu
#define HOH_RING_FULL_DROPS          0x120u
#define HOH_RING_STOP_DROPS          0x124u
#define HOH_RING_QUEUE_DROPS         0x128u
#define HOH_SNAP_ADDR_LO             0x140u
#define HOH_SNAP_ADDR_HI             0x144u
#define HOH_SNAP_CTRL                0x148u
#define HOH_SNAP_REQ                 0x14Cu
#define HOH_SNAP_STATUS              0x150u

#define HOH_VERSION_MINOR_SHIFT      0
#define HOH_VERSION_MINOR_MASK       0xFFu
#define HOH_VERSION_MAJOR_SHIFT      8
#define HOH_VERSION_MAJOR_MASK       0xFFu
#define HOH_VERSION_RESET            0x00000100u

#define HOH_BUILD_STREAMS_SHIFT      0
#define HOH_BUILD_STREAMS_MASK       0x7u
#define HOH_BUILD_CARRIERS_SHIFT     4
#define HOH_BUILD_CARRIERS_MASK      0x3u
#define HOH_BUILD_ENTRIES_SHIFT      8
#define HOH_BUILD_ENTRIES_MASK       0xFu
#define HOH_BUILD_EQUALIZER_SHIFT    16
#define HOH_BUILD_EQUALIZER_MASK     0x1u
#define HOH_BUILD_RECEIVER_SHIFT     17
#define HOH_BUILD_RECEIVER_MASK      0x1u
#define HOH_BUILD_SCANNER_VALUE      0x00000824u
#define HOH_BUILD_RECEIVER_VALUE     0x00030412u

#define HOH_STATUS_REPLICA_READY_SHIFT 0
#define HOH_STATUS_REPLICA_READY_MASK  0x1u
#define HOH_STATUS_RUNNING_SHIFT     4
#define HOH_STATUS_RUNNING_MASK      0x3u

#define HOH_CTRL_ENABLE_SHIFT        0
#define HOH_CTRL_ENABLE_MASK         0x3u
#define HOH_CTRL_SOFT_RESET_SHIFT    8
#define HOH_CTRL_SOFT_RESET_MASK     0x3u

/* interrupt bits, same in IRQ_STATUS, IRQ_ENABLE and IRQ_RAW */
#define HOH_IRQ_RECORD               (1u << 0)
#define HOH_IRQ_RING_FULL            (1u << 1)
#define HOH_IRQ_DMA_ERROR            (1u << 2)
#define HOH_IRQ_SNAPSHOT             (1u << 3)
#define HOH_IRQ_CELL_PENDING         (1u << 4)
#define HOH_IRQ_CELL_LOST            (1u << 5)
#define HOH_IRQ_PENDING_TIMEOUT      (1u << 6)
#define HOH_IRQ_DEADLINE_DROP        (1u << 7)
#define HOH_IRQ_PPS0                 (1u << 8)
#define HOH_IRQ_PPS1                 (1u << 9)
#define HOH_IRQ_EQ_DROP              (1u << 10)
#define HOH_IRQ_REPLICA_READY        (1u << 11)

#define HOH_FFT_WINDOW_RESET         3379200u
#define HOH_FFT_WINDOW_MIN           1024u

#define HOH_SEQ_NEXT_MASK            0xFFFFu

#define HOH_CP_CFG_RHO_SHIFT         0
#define HOH_CP_CFG_RHO_MASK          0xFFFFu
#define HOH_CP_CFG_RHO_MIN           1u
#define HOH_CP_CFG_RHO_MAX           32768u
#define HOH_CP_CFG_BIAS_SHIFT        16
#define HOH_CP_CFG_BIAS_MASK         0xFFFFu
#define HOH_CP_CFG_RESET             0x27B34000u

#define HOH_RING_BASE_LO_MASK        0xFFFFFFC0u
#define HOH_RING_BASE_HI_MASK        0xFFu
#define HOH_RING_SIZE_MASK           0xFFFFu
#define HOH_RING_SIZE_RESET          16u
#define HOH_RING_SIZE_MIN            2u
#define HOH_RING_PTR_MASK            0xFFFFu
#define HOH_RING_CTRL_ENABLE         (1u << 0)
#define HOH_RING_STATUS_STOPPED      (1u << 0)
#define HOH_RING_STATUS_BRESP_SHIFT  1
#define HOH_RING_STATUS_BRESP_MASK   0x3u
#define HOH_RING_STATUS_BUSY         (1u << 3)
#define HOH_RING_STATUS_FULL         (1u << 4)
#define HOH_RING_CLEAR_ERROR         (1u << 0)

#define HOH_SNAP_ADDR_LO_MASK        0xFFFFFFC0u
#define HOH_SNAP_ADDR_HI_MASK        0xFFu
#define HOH_SNAP_CTRL_CELL_SHIFT     0
#define HOH_SNAP_CTRL_CELL_MASK      0xFu
#define HOH_SNAP_REQ_REQUEST         (1u << 0)
#define HOH_SNAP_STATUS_BUSY         (1u << 0)
#define HOH_SNAP_STATUS_DONE         (1u << 1)
#define HOH_SNAP_STATUS_CANCELLED    (1u << 2)

/* carrier registers, offsets from HOH_CARRIER_BASE(c) */
#define HOH_CAR_BW                   0x000u
#define HOH_CAR_PRELOAD_LO           0x004u
#define HOH_CAR_PRELOAD_HI           0x008u
#define HOH_CAR_STATUS               0x00Cu
#define HOH_CAR_INDEX_LO             0x010u
#define HOH_CAR_INDEX_HI             0x014u
#define HOH_CAR_FRAMES               0x018u
#define HOH_SEARCH_CFG               0x020u
#define HOH_DETECT_THRESHOLD         0x024u
#define HOH_CONFIRM_CFG              0x028u
#define HOH_SSS_THRESHOLD            0x02Cu
#define HOH_BACKOFF                  0x030u
#define HOH_DL_MASK                  0x034u
#define HOH_SSS_CFG                  0x038u
#define HOH_DLL_ACQ                  0x040u
#define HOH_DLL_TRK                  0x044u
#define HOH_FLL_ACQ                  0x048u
#define HOH_FLL_TRK                  0x04Cu
#define HOH_LOCK_WINDOWS             0x050u
#define HOH_LOCK_ERRORS              0x054u
#define HOH_LOCK_SINR                0x058u
#define HOH_FIRSTPATH_CFG            0x060u
#define HOH_NOISE_CFG                0x064u
#define HOH_PPS0_COUNT               0x080u
#define HOH_PPS0_INDEX_LO            0x084u
#define HOH_PPS0_INDEX_HI            0x088u
#define HOH_PPS0_PHASE               0x08Cu
#define HOH_PPS1_COUNT               0x090u
#define HOH_PPS1_INDEX_LO            0x094u
#define HOH_PPS1_INDEX_HI            0x098u
#define HOH_PPS1_PHASE               0x09Cu
#define HOH_EQ_CTRL                  0x0C0u
#define HOH_EQ_DROPS                 0x0C4u
#define HOH_STREAM_GAPS(a)           (0x100u + 0x10u * (uint32_t)(a))
#define HOH_STREAM_OVERRUNS(a)       (0x104u + 0x10u * (uint32_t)(a))
#define HOH_STREAM_OVERFLOWS(a)      (0x108u + 0x10u * (uint32_t)(a))
#define HOH_STREAM_DISCARDS(a)       (0x10Cu + 0x10u * (uint32_t)(a))
#define HOH_DEADLINE_DROPS           0x140u
#define HOH_CONFIRM_STARTS           0x144u
#define HOH_CONFIRM_REJECTS          0x148u
#define HOH_PENDING_TIMEOUTS         0x14Cu
#define HOH_COMMAND_REJECTS          0x150u

#define HOH_BW_1M4                   0u
#define HOH_BW_3M                    1u
#define HOH_BW_5M                    2u
#define HOH_BW_10M                   3u
#define HOH_BW_15M                   4u
#define HOH_BW_20M                   5u
#define HOH_CAR_BW_MASK              0x7u
#define HOH_CAR_PRELOAD_HI_MASK      0xFFFFu

#define HOH_CAR_STATUS_ACTIVE        (1u << 0)
#define HOH_CAR_STATUS_TICK          (1u << 1)
#define HOH_CAR_STATUS_SEARCHING     (1u << 2)
#define HOH_CAR_STATUS_HALF_FRAMES_SHIFT 4
#define HOH_CAR_STATUS_HALF_FRAMES_MASK  0xFu
#define HOH_CAR_STATUS_CONFIRMING_SHIFT  8
#define HOH_CAR_STATUS_CONFIRMING_MASK   0xFu
#define HOH_CAR_INDEX_HI_MASK        0xFFFFu

#define HOH_SEARCH_CFG_EN            (1u << 0)
#define HOH_SEARCH_CFG_HALF_FRAMES_SHIFT 4
#define HOH_SEARCH_CFG_HALF_FRAMES_MASK  0xFu
#define HOH_SEARCH_CFG_RESET         0x00000021u

#define HOH_DETECT_THRESHOLD_MASK    0xFFFFFFu
#define HOH_DETECT_THRESHOLD_RESET   0x00001D80u

#define HOH_CONFIRM_CFG_MAX_SHIFT    0
#define HOH_CONFIRM_CFG_MAX_MASK     0x3u
#define HOH_CONFIRM_CFG_CP_SYMBOLS_SHIFT 4
#define HOH_CONFIRM_CFG_CP_SYMBOLS_MASK  0xFu
#define HOH_CONFIRM_CFG_DUPLEX_HINT_SHIFT 16
#define HOH_CONFIRM_CFG_DUPLEX_HINT_MASK  0x3u
#define HOH_CONFIRM_CFG_PREFIX_HINT_SHIFT 20
#define HOH_CONFIRM_CFG_PREFIX_HINT_MASK  0x3u
#define HOH_CONFIRM_CFG_TIMEOUT_SHIFT 24
#define HOH_CONFIRM_CFG_TIMEOUT_MASK 0xFFu
#define HOH_CONFIRM_CFG_RESET        0x14000082u
#define HOH_HINT_BOTH                0u
#define HOH_HINT_FDD                 1u
#define HOH_HINT_TDD                 2u
#define HOH_HINT_NORMAL              1u
#define HOH_HINT_EXTENDED            2u

#define HOH_SSS_THRESHOLD_MASK       0xFFFFu
#define HOH_SSS_THRESHOLD_RESET      0x00000200u
#define HOH_BACKOFF_MASK             0xFFu
#define HOH_DL_MASK_MASK             0x3FFu
#define HOH_DL_MASK_RESET            0x021u
#define HOH_SSS_CFG_SMOOTH           (1u << 0)
#define HOH_SSS_CFG_RESET            0x00000001u

#define HOH_GAIN_KP_SHIFT            0
#define HOH_GAIN_KP_MASK             0xFFFFu
#define HOH_GAIN_KI_SHIFT            16
#define HOH_GAIN_KI_MASK             0xFFFFu
#define HOH_DLL_ACQ_RESET            0x08004000u
#define HOH_DLL_TRK_RESET            0x00801000u
#define HOH_FLL_ACQ_RESET            0x08004000u
#define HOH_FLL_TRK_RESET            0x01001000u

#define HOH_LOCK_SLOTS_SHIFT         0
#define HOH_LOCK_SLOTS_MASK          0xFFu
#define HOH_UNLOCK_SLOTS_SHIFT       8
#define HOH_UNLOCK_SLOTS_MASK        0xFFu
#define HOH_LOCK_WINDOWS_RESET       0x00002814u
#define HOH_LOCK_TIMING_SHIFT        0
#define HOH_LOCK_TIMING_MASK         0xFFFFu
#define HOH_LOCK_FREQ_SHIFT          16
#define HOH_LOCK_FREQ_MASK           0xFFFFu
#define HOH_LOCK_ERRORS_RESET        0x00830010u
#define HOH_LOCK_SINR_MASK           0xFFFFu

#define HOH_PEAK_FRACTION_SHIFT      0
#define HOH_PEAK_FRACTION_MASK       0xFFu
#define HOH_NOISE_MULTIPLE_SHIFT     8
#define HOH_NOISE_MULTIPLE_MASK      0xFFu
#define HOH_FIRSTPATH_CFG_RESET      0x00004020u
#define HOH_SPREAD_MULTIPLE_SHIFT    0
#define HOH_SPREAD_MULTIPLE_MASK     0xFFu
#define HOH_NOISE_CFG_RESET          0x00000020u

#define HOH_PPS_INDEX_HI_MASK        0xFFFFu
#define HOH_PPS_PHASE_MASK           0xFFu

#define HOH_EQ_CTRL_MRC              (1u << 0)

/* cell registers, offsets from HOH_CELL_BASE(cell) */
#define HOH_CELL_STATUS              0x00u
#define HOH_CELL_TIMING_LO           0x04u
#define HOH_CELL_TIMING_HI           0x08u
#define HOH_CELL_FREQ                0x0Cu
#define HOH_SEED_TIMING_LO           0x10u
#define HOH_SEED_TIMING_HI           0x14u
#define HOH_SEED_FREQ                0x18u
#define HOH_SEED_CFG                 0x1Cu
#define HOH_CELL_CMD                 0x20u
#define HOH_CELL_CMD_STATUS          0x24u

#define HOH_CELL_STATUS_STATE_SHIFT  0
#define HOH_CELL_STATUS_STATE_MASK   0x7u
#define HOH_CELL_STATUS_GEN_SHIFT    4
#define HOH_CELL_STATUS_GEN_MASK     0xFu
#define HOH_CELL_STATUS_CELL_ID_SHIFT 8
#define HOH_CELL_STATUS_CELL_ID_MASK 0x1FFu
#define HOH_CELL_STATUS_EXTENDED_CP  (1u << 17)
#define HOH_CELL_STATUS_TDD          (1u << 18)
#define HOH_CELL_STATUS_SERVING      (1u << 19)
#define HOH_CELL_STATUS_LOCK_SHIFT   20
#define HOH_CELL_STATUS_LOCK_MASK    0x3u
#define HOH_CELL_STATUS_DL_MASK_SHIFT 22
#define HOH_CELL_STATUS_DL_MASK_MASK 0x3FFu

#define HOH_TIMING_HI_INDEX_SHIFT    0
#define HOH_TIMING_HI_INDEX_MASK     0xFFFFu
#define HOH_TIMING_HI_FRAC_SHIFT     16
#define HOH_TIMING_HI_FRAC_MASK      0xFFu

#define HOH_SEED_CFG_CELL_ID_SHIFT   0
#define HOH_SEED_CFG_CELL_ID_MASK    0x1FFu
#define HOH_SEED_CFG_EXTENDED_CP     (1u << 9)
#define HOH_SEED_CFG_TDD             (1u << 10)
#define HOH_SEED_CFG_DL_MASK_SHIFT   16
#define HOH_SEED_CFG_DL_MASK_MASK    0x3FFu
#define HOH_CELL_ID_MAX              503u
#define HOH_SEED_FREQ_MIN            (-32 * 65536)
#define HOH_SEED_FREQ_MAX            (31 * 65536)

#define HOH_CELL_CMD_OP_SHIFT        0
#define HOH_CELL_CMD_OP_MASK         0x3u
#define HOH_CELL_CMD_GEN_SHIFT       4
#define HOH_CELL_CMD_GEN_MASK        0xFu
#define HOH_CMD_SEED                 1u
#define HOH_CMD_TABLE_READY          2u
#define HOH_CMD_DROP                 3u
#define HOH_CELL_CMD_VALUE(op, gen)  ((((uint32_t)(op) & HOH_CELL_CMD_OP_MASK) << HOH_CELL_CMD_OP_SHIFT) | \
                                      (((uint32_t)(gen) & HOH_CELL_CMD_GEN_MASK) << HOH_CELL_CMD_GEN_SHIFT))

#define HOH_CMD_STATUS_RESULT_SHIFT  0
#define HOH_CMD_STATUS_RESULT_MASK   0x3u
#define HOH_CMD_STATUS_OP_SHIFT      2
#define HOH_CMD_STATUS_OP_MASK       0x3u
#define HOH_CMD_STATUS_REASON_SHIFT  4
#define HOH_CMD_STATUS_REASON_MASK   0x7u
#define HOH_CMD_RESULT_NONE          0u
#define HOH_CMD_RESULT_ACCEPTED      1u
#define HOH_CMD_RESULT_REJECTED      2u
#define HOH_CMD_REASON_NONE          0u
#define HOH_CMD_REASON_GENERATION    1u
#define HOH_CMD_REASON_STATE         2u
#define HOH_CMD_REASON_IDENTITY      3u
#define HOH_CMD_REASON_STOPPED       4u

#define HOH_CELL_FREE                0u
#define HOH_CELL_CONFIRM             1u
#define HOH_CELL_PENDING             2u
#define HOH_CELL_TRACK               3u
#define HOH_CELL_LOST                4u

/* record */
struct hoh_record {
    uint64_t w0;
    uint64_t w1;
    uint64_t w2;
    uint64_t w3;
    uint64_t w4;
    uint64_t w5;
    uint64_t w6;
    uint64_t w7;
};

_Static_assert(sizeof(struct hoh_record) == 64, "record is 64 bytes");

#define HOH_RECORD_BYTES             64u

#define HOH_REC_SEQ_NUMBER_WORD      0
#define HOH_REC_SEQ_NUMBER_SHIFT     0
#define HOH_REC_SEQ_NUMBER_MASK      0xFFFFull
#define HOH_REC_CELL_ID_WORD         0
#define HOH_REC_CELL_ID_SHIFT        16
#define HOH_REC_CELL_ID_MASK         0x1FFull
#define HOH_REC_CARRIER_WORD         0
#define HOH_REC_CARRIER_SHIFT        25
#define HOH_REC_CARRIER_MASK         0x1ull
#define HOH_REC_ENTRY_WORD           0
#define HOH_REC_ENTRY_SHIFT          26
#define HOH_REC_ENTRY_MASK           0x7ull
#define HOH_REC_SLOT_WORD            0
#define HOH_REC_SLOT_SHIFT           32
#define HOH_REC_SLOT_MASK            0x1Full
#define HOH_REC_LOCK_WORD            0
#define HOH_REC_LOCK_SHIFT           40
#define HOH_REC_LOCK_MASK            0x3ull
#define HOH_REC_EXTENDED_CP_WORD     0
#define HOH_REC_EXTENDED_CP_SHIFT    42
#define HOH_REC_EXTENDED_CP_MASK     0x1ull
#define HOH_REC_TDD_WORD             0
#define HOH_REC_TDD_SHIFT            43
#define HOH_REC_TDD_MASK             0x1ull
#define HOH_REC_FLAGS_WORD           0
#define HOH_REC_FLAGS_SHIFT          48
#define HOH_REC_FLAGS_MASK           0xFFull
#define HOH_REC_BW_WORD              0
#define HOH_REC_BW_SHIFT             56
#define HOH_REC_BW_MASK              0x7ull

#define HOH_REC_FRAME_START_WORD     1
#define HOH_REC_FRAME_START_SHIFT    0
#define HOH_REC_FRAME_START_MASK     0xFFFFFFFFFFFFull
#define HOH_REC_FRAME_FRAC_WORD      1
#define HOH_REC_FRAME_FRAC_SHIFT     48
#define HOH_REC_FRAME_FRAC_MASK      0xFFull

#define HOH_REC_PPS_COUNT_WORD       2
#define HOH_REC_PPS_COUNT_SHIFT      0
#define HOH_REC_PPS_COUNT_MASK       0xFFFFFFFFull
#define HOH_REC_PPS_PHASE_WORD       2
#define HOH_REC_PPS_PHASE_SHIFT      32
#define HOH_REC_PPS_PHASE_MASK       0xFFull

#define HOH_REC_PPS_OFFSET_WORD      3
#define HOH_REC_PPS_OFFSET_SHIFT     0
#define HOH_REC_PPS_OFFSET_MASK      0xFFFFFFFFFFFFull
#define HOH_REC_PPS_OFFSET_BITS      48

#define HOH_REC_FREQ_OFFSET_WORD     4
#define HOH_REC_FREQ_OFFSET_SHIFT    0
#define HOH_REC_FREQ_OFFSET_MASK     0xFFFFFFFFull
#define HOH_REC_FREQ_OFFSET_BITS     32
#define HOH_REC_FREQ_WORD_WORD       4
#define HOH_REC_FREQ_WORD_SHIFT      32
#define HOH_REC_FREQ_WORD_MASK       0xFFFFFFFFull

#define HOH_REC_RS_POWER_WORD        5
#define HOH_REC_RS_POWER_SHIFT       0
#define HOH_REC_RS_POWER_MASK        0xFFFFull
#define HOH_REC_NOISE_WORD           5
#define HOH_REC_NOISE_SHIFT          16
#define HOH_REC_NOISE_MASK           0xFFFFull
#define HOH_REC_SINR_WORD            5
#define HOH_REC_SINR_SHIFT           32
#define HOH_REC_SINR_MASK            0xFFFFull
#define HOH_REC_DELAY_SPREAD_WORD    5
#define HOH_REC_DELAY_SPREAD_SHIFT   48
#define HOH_REC_DELAY_SPREAD_MASK    0xFFFFull

#define HOH_REC_TIMING_ERROR_WORD    6
#define HOH_REC_TIMING_ERROR_SHIFT   0
#define HOH_REC_TIMING_ERROR_MASK    0xFFFFull
#define HOH_REC_FREQ_ERROR_WORD      6
#define HOH_REC_FREQ_ERROR_SHIFT     16
#define HOH_REC_FREQ_ERROR_MASK      0xFFFFull

#define HOH_REC_LAST_INDEX_WORD      7
#define HOH_REC_LAST_INDEX_SHIFT     0
#define HOH_REC_LAST_INDEX_MASK      0xFFFFFFFFFFFFull

#define HOH_REC_WORD_(rec, n)        ((n) == 0 ? (rec)->w0 : (n) == 1 ? (rec)->w1 : \
                                      (n) == 2 ? (rec)->w2 : (n) == 3 ? (rec)->w3 : \
                                      (n) == 4 ? (rec)->w4 : (n) == 5 ? (rec)->w5 : \
                                      (n) == 6 ? (rec)->w6 : (rec)->w7)
#define HOH_REC_GET(rec, field)      ((HOH_REC_WORD_(rec, HOH_REC_##field##_WORD) >> HOH_REC_##field##_SHIFT) & \
                                      HOH_REC_##field##_MASK)

/* sign extension of a field of the given width */
#define HOH_SIGN_EXTEND(value, bits) ((int64_t)((uint64_t)(value) << (64 - (bits))) >> (64 - (bits)))

/* record flag bits */
#define HOH_REC_FLAG_INVALID         (1u << 0)
#define HOH_REC_FLAG_DEADLINE        (1u << 1)
#define HOH_REC_FLAG_NO_MEAS         (1u << 2)
#define HOH_REC_FLAG_TIMING_VALID    (1u << 3)
#define HOH_REC_FLAG_FREQ_VALID      (1u << 4)
#define HOH_REC_FLAG_PPS_VALID       (1u << 5)
#define HOH_REC_FLAG_EARLIER_SET     (1u << 6)

#define HOH_LOCK_ACQUIRING           0u
#define HOH_LOCK_LOCKED              1u
#define HOH_LOCK_HOLDOVER            2u
#define HOH_LOCK_LOST                3u

/* snapshot */
#define HOH_SNAP_BYTES               1088u
#define HOH_SNAP_TAPS                64u
#define HOH_SNAP_TAP_OFFSET(q, j)    (64u + 256u * (uint32_t)(q) + 4u * (uint32_t)(j))
#define HOH_SNAP_FIRST_TAP_SHIFT     0
#define HOH_SNAP_FIRST_TAP_MASK      0xFFFFull
#define HOH_SNAP_CIR_SIZE_SHIFT      16
#define HOH_SNAP_CIR_SIZE_MASK       0xFFFFull
#define HOH_SNAP_EXPONENT_SHIFT(q)   (32u + 8u * (uint32_t)(q))
#define HOH_SNAP_EXPONENT_MASK       0xFFull

/* record latency in cycles from the tick of last_index */
#define HOH_D_1M4                    54272u
#define HOH_D_3M                     55296u
#define HOH_D_5M                     57856u
#define HOH_D_10M                    62976u
#define HOH_D_15M                    74240u
#define HOH_D_20M                    82432u

#endif
