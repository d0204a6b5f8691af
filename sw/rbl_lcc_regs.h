/* =============================================================================
 * rbl_lcc_regs.h : Rabaul-LCC registers and status beat for software
 * ============================================================================= */

#ifndef RBL_LCC_REGS_H
#define RBL_LCC_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets (bytes from the APB base)
 * -------------------------------------------------------------------------- */
#define RBL_LCC_ETA_OFFSET            0x000u
#define RBL_LCC_NS_OFFSET             0x004u
#define RBL_LCC_SNAPSHOT_OFFSET       0x008u
#define RBL_LCC_STATUS_OFFSET         0x00Cu
#define RBL_LCC_BUILD_CODE_OFFSET     0x010u
#define RBL_LCC_BUILD_FIELD_OFFSET    0x014u
#define RBL_LCC_FRAMES_IN_OFFSET      0x020u
#define RBL_LCC_FRAMES_OUT_OFFSET     0x024u
#define RBL_LCC_SUCCESSES_OFFSET      0x028u
#define RBL_LCC_FALLBACKS_OFFSET      0x02Cu
#define RBL_LCC_CORRECTED_OFFSET      0x030u
#define RBL_LCC_LEN_ERRORS_OFFSET     0x034u
#define RBL_LCC_SHADOW_0_OFFSET       0x040u
#define RBL_LCC_SHADOW_1_OFFSET       0x044u
#define RBL_LCC_SHADOW_2_OFFSET       0x048u
#define RBL_LCC_SHADOW_3_OFFSET       0x04Cu
#define RBL_LCC_SHADOW_4_OFFSET       0x050u
#define RBL_LCC_SHADOW_5_OFFSET       0x054u

/* -----------------------------------------------------------------------------
 * Counters
 * -------------------------------------------------------------------------- */
/* Index of each counter; its shadow holds the same index. */
#define RBL_LCC_COUNTER_COUNT         6u
#define RBL_LCC_CNT_FRAMES_IN         0u
#define RBL_LCC_CNT_FRAMES_OUT        1u
#define RBL_LCC_CNT_SUCCESSES         2u
#define RBL_LCC_CNT_FALLBACKS         3u
#define RBL_LCC_CNT_CORRECTED         4u
#define RBL_LCC_CNT_LEN_ERRORS        5u

#define RBL_LCC_COUNTER_OFFSET(index) (RBL_LCC_FRAMES_IN_OFFSET + 4u * (index))
#define RBL_LCC_SHADOW_OFFSET(index)  (RBL_LCC_SHADOW_0_OFFSET + 4u * (index))

/* -----------------------------------------------------------------------------
 * Fields
 * -------------------------------------------------------------------------- */
#define RBL_LCC_ETA_VALUE_SHIFT              0u
#define RBL_LCC_ETA_VALUE_MASK               0x0000000Fu

#define RBL_LCC_NS_VALUE_SHIFT               0u
#define RBL_LCC_NS_VALUE_MASK                0x000000FFu

#define RBL_LCC_SNAPSHOT_TAKE_SHIFT          0u
#define RBL_LCC_SNAPSHOT_TAKE_MASK           0x00000001u

#define RBL_LCC_STATUS_IDLE_SHIFT            0u
#define RBL_LCC_STATUS_IDLE_MASK             0x00000001u
#define RBL_LCC_STATUS_IN_FLIGHT_SHIFT       4u
#define RBL_LCC_STATUS_IN_FLIGHT_MASK        0x000000F0u

#define RBL_LCC_BUILD_CODE_NSYM_SHIFT        0u
#define RBL_LCC_BUILD_CODE_NSYM_MASK         0x000000FFu
#define RBL_LCC_BUILD_CODE_ETA_MAX_SHIFT     8u
#define RBL_LCC_BUILD_CODE_ETA_MAX_MASK      0x00000F00u
#define RBL_LCC_BUILD_CODE_FCR_SHIFT         16u
#define RBL_LCC_BUILD_CODE_FCR_MASK          0x00FF0000u

#define RBL_LCC_BUILD_FIELD_POLY_SHIFT       0u
#define RBL_LCC_BUILD_FIELD_POLY_MASK        0x000001FFu

/* -----------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
/* ETA resets to the ETA_MAX of the build. BUILD_CODE and BUILD_FIELD are
 * given for the default parameters FCR = 0 and FIELD_POLY = 0x11D. */
#define RBL_LCC_NS_RESET                     0x000000FFu
#define RBL_LCC_SNAPSHOT_RESET               0x00000000u
#define RBL_LCC_STATUS_RESET                 0x00000001u
#define RBL_LCC_COUNTER_RESET                0x00000000u
#define RBL_LCC_BUILD_FIELD_RESET            0x0000011Du

#define RBL_LCC_255_239_ETA_RESET            0x00000003u
#define RBL_LCC_255_239_BUILD_CODE_RESET     0x00000310u

#define RBL_LCC_255_223_ETA_RESET            0x00000004u
#define RBL_LCC_255_223_BUILD_CODE_RESET     0x00000420u

/* -----------------------------------------------------------------------------
 * Status beat (output tdata[15:0] of the beat with tlast)
 * -------------------------------------------------------------------------- */
#define RBL_LCC_BEAT_SUCCESS_SHIFT           0u
#define RBL_LCC_BEAT_SUCCESS_MASK            0x0001u
#define RBL_LCC_BEAT_FALLBACK_SHIFT          1u
#define RBL_LCC_BEAT_FALLBACK_MASK           0x0002u
#define RBL_LCC_BEAT_LEN_ERR_SHIFT           2u
#define RBL_LCC_BEAT_LEN_ERR_MASK            0x0004u
#define RBL_LCC_BEAT_SELECTED_SHIFT          3u
#define RBL_LCC_BEAT_SELECTED_MASK           0x0008u
#define RBL_LCC_BEAT_VECTOR_SHIFT            4u
#define RBL_LCC_BEAT_VECTOR_MASK             0x00F0u
#define RBL_LCC_BEAT_COUNT_SHIFT             8u
#define RBL_LCC_BEAT_COUNT_MASK              0xFF00u

/* -----------------------------------------------------------------------------
 * Field access
 * -------------------------------------------------------------------------- */
#define RBL_LCC_FIELD_GET(value, field) \
  (((value) & field##_MASK) >> field##_SHIFT)
#define RBL_LCC_FIELD_SET(value, field) \
  (((value) << field##_SHIFT) & field##_MASK)

#endif /* RBL_LCC_REGS_H */
