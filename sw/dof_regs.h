#ifndef DOF_REGS_H
#define DOF_REGS_H

/* identification */
#define DOF_ID_OFFSET                    0x000u
#define DOF_ID_MINOR_SHIFT               0u
#define DOF_ID_MINOR_MASK                0x000000ffu
#define DOF_ID_MAJOR_SHIFT               8u
#define DOF_ID_MAJOR_MASK                0x0000ff00u
#define DOF_ID_CODE_SHIFT                16u
#define DOF_ID_CODE_MASK                 0xffff0000u
#define DOF_ID_RESET                     0x444f0100u

#define DOF_BUILD_OFFSET                 0x004u
#define DOF_BUILD_MAX_WIDTH_SHIFT        0u
#define DOF_BUILD_MAX_WIDTH_MASK         0x00000fffu
#define DOF_BUILD_MAX_LEVELS_SHIFT       12u
#define DOF_BUILD_MAX_LEVELS_MASK        0x0000f000u
#define DOF_BUILD_V_RANGE_SHIFT          16u
#define DOF_BUILD_V_RANGE_MASK           0x003f0000u
#define DOF_BUILD_WARP_ROWS_SHIFT        24u
#define DOF_BUILD_WARP_ROWS_MASK         0x0f000000u

/* live control and commands */
#define DOF_CTRL_OFFSET                  0x008u
#define DOF_CTRL_ENABLE_SHIFT            0u
#define DOF_CTRL_ENABLE_MASK             0x00000001u
#define DOF_CTRL_SOURCE_MEMORY_SHIFT     1u
#define DOF_CTRL_SOURCE_MEMORY_MASK      0x00000002u
#define DOF_CTRL_CFG_HOLD_SHIFT          2u
#define DOF_CTRL_CFG_HOLD_MASK           0x00000004u

#define DOF_CMD_OFFSET                   0x00cu
#define DOF_CMD_START_SHIFT              0u
#define DOF_CMD_START_MASK               0x00000001u
#define DOF_CMD_ABORT_SHIFT              1u
#define DOF_CMD_ABORT_MASK               0x00000002u

/* engine status, cleared by rst_n */
#define DOF_STATUS_OFFSET                0x010u
#define DOF_STATUS_BUSY_SHIFT            0u
#define DOF_STATUS_BUSY_MASK             0x00000001u
#define DOF_STATUS_FRONT_BUSY_SHIFT      1u
#define DOF_STATUS_FRONT_BUSY_MASK       0x00000002u
#define DOF_STATUS_BACK_BUSY_SHIFT       2u
#define DOF_STATUS_BACK_BUSY_MASK        0x00000004u
#define DOF_STATUS_PENDING_SHIFT         3u
#define DOF_STATUS_PENDING_MASK          0x00000008u
#define DOF_STATUS_START_HELD_SHIFT      4u
#define DOF_STATUS_START_HELD_MASK       0x00000010u
#define DOF_STATUS_REF_VALID_SHIFT       5u
#define DOF_STATUS_REF_VALID_MASK        0x00000020u
#define DOF_STATUS_DRAINING_SHIFT        6u
#define DOF_STATUS_DRAINING_MASK         0x00000040u
#define DOF_STATUS_DROPPING_SHIFT        7u
#define DOF_STATUS_DROPPING_MASK         0x00000080u
#define DOF_STATUS_PRIOR_VALID_SHIFT     8u
#define DOF_STATUS_PRIOR_VALID_MASK      0x00000100u
#define DOF_STATUS_NEXT_FRAME_SHIFT      16u
#define DOF_STATUS_NEXT_FRAME_MASK       0xffff0000u

#define DOF_ROW_PROGRESS_OFFSET          0x014u
#define DOF_ROW_PROGRESS_ROWS_SHIFT      0u
#define DOF_ROW_PROGRESS_ROWS_MASK       0x00000fffu
#define DOF_ROW_PROGRESS_FRAME_SHIFT     16u
#define DOF_ROW_PROGRESS_FRAME_MASK      0xffff0000u

#define DOF_LINE_CYCLES_OFFSET           0x018u
#define DOF_LINE_CYCLES_CYCLES_SHIFT     0u
#define DOF_LINE_CYCLES_CYCLES_MASK      0x00ffffffu

#define DOF_BP_CYCLES_OFFSET             0x01cu
#define DOF_BP_CYCLES_CYCLES_SHIFT       0u
#define DOF_BP_CYCLES_CYCLES_MASK        0xffffffffu

/* frame records, cleared by presetn */
#define DOF_LAST_FRAME_OFFSET            0x020u
#define DOF_LAST_FRAME_OUTCOME_SHIFT     0u
#define DOF_LAST_FRAME_OUTCOME_MASK      0x00000007u
#define DOF_LAST_FRAME_PRIOR_SHIFT       4u
#define DOF_LAST_FRAME_PRIOR_MASK        0x00000010u
#define DOF_LAST_FRAME_FRAME_SHIFT       16u
#define DOF_LAST_FRAME_FRAME_MASK        0xffff0000u

#define DOF_OUTCOME_NONE                 0u
#define DOF_OUTCOME_COMPLETE             1u
#define DOF_OUTCOME_TRUNCATED            2u
#define DOF_OUTCOME_ABORTED              3u
#define DOF_OUTCOME_DROPPED              4u
#define DOF_OUTCOME_NO_REFERENCE         5u

#define DOF_VALID_COUNT_OFFSET           0x024u
#define DOF_VALID_COUNT_COUNT_SHIFT      0u
#define DOF_VALID_COUNT_COUNT_MASK       0xffffffffu

#define DOF_STATS_FRAME_OFFSET           0x028u
#define DOF_STATS_FRAME_FRAME_SHIFT      0u
#define DOF_STATS_FRAME_FRAME_MASK       0x0000ffffu
#define DOF_STATS_FRAME_VALID_SHIFT      16u
#define DOF_STATS_FRAME_VALID_MASK       0x00010000u

/* frame counters, 16 bits, wrap */
#define DOF_FRAMES_STARTED_OFFSET        0x030u
#define DOF_FRAMES_COMPLETE_OFFSET       0x034u
#define DOF_FRAMES_TRUNCATED_OFFSET      0x038u
#define DOF_FRAMES_ABORTED_OFFSET        0x03cu
#define DOF_FRAMES_DROPPED_OFFSET        0x040u
#define DOF_FRAMES_NO_REF_OFFSET         0x044u
#define DOF_FRAMES_REJECTED_OFFSET       0x048u
#define DOF_FRAMES_PRIOR_OFFSET          0x04cu
#define DOF_FRAMES_COUNT_SHIFT           0u
#define DOF_FRAMES_COUNT_MASK            0x0000ffffu

/* stream error counters, wrap */
#define DOF_SHORT_LINES_OFFSET           0x050u
#define DOF_LONG_LINES_OFFSET            0x054u
#define DOF_EXTRA_ROWS_OFFSET            0x058u
#define DOF_STREAM_COUNT_SHIFT           0u
#define DOF_STREAM_COUNT_MASK            0x0000ffffu
#define DOF_STRAY_PIXELS_OFFSET          0x05cu
#define DOF_STRAY_PIXELS_COUNT_SHIFT     0u
#define DOF_STRAY_PIXELS_COUNT_MASK      0xffffffffu

/* first memory error */
#define DOF_AXI_ERR_INFO_OFFSET          0x060u
#define DOF_AXI_ERR_INFO_VALID_SHIFT     0u
#define DOF_AXI_ERR_INFO_VALID_MASK      0x00000001u
#define DOF_AXI_ERR_INFO_CLIENT_SHIFT    4u
#define DOF_AXI_ERR_INFO_CLIENT_MASK     0x00000030u
#define DOF_AXI_ERR_INFO_RESP_SHIFT      8u
#define DOF_AXI_ERR_INFO_RESP_MASK       0x00000300u
#define DOF_AXI_ERR_INFO_COUNT_SHIFT     16u
#define DOF_AXI_ERR_INFO_COUNT_MASK      0xffff0000u

#define DOF_AXI_ERR_ADDR_LO_OFFSET       0x064u
#define DOF_AXI_ERR_ADDR_HI_OFFSET       0x068u
#define DOF_AXI_ERR_ADDR_HI_MASK         0x000000ffu

#define DOF_AXI_ID_PYRAMID               0u
#define DOF_AXI_ID_FLOW                  1u
#define DOF_AXI_ID_BAND                  2u
#define DOF_AXI_ID_SOURCE                3u

/* interrupts */
#define DOF_INT_STATUS_OFFSET            0x070u
#define DOF_INT_ENABLE_OFFSET            0x074u
#define DOF_INT_FRAME_SHIFT              0u
#define DOF_INT_FRAME_MASK               0x00000001u
#define DOF_INT_ROW_SHIFT                1u
#define DOF_INT_ROW_MASK                 0x00000002u
#define DOF_INT_LINE_SHIFT               8u
#define DOF_INT_LINE_MASK                0x00000100u
#define DOF_INT_TRUNCATED_SHIFT          9u
#define DOF_INT_TRUNCATED_MASK           0x00000200u
#define DOF_INT_EXTRA_ROWS_SHIFT         10u
#define DOF_INT_EXTRA_ROWS_MASK          0x00000400u
#define DOF_INT_STRAY_SHIFT              11u
#define DOF_INT_STRAY_MASK               0x00000800u
#define DOF_INT_DROPPED_SHIFT            12u
#define DOF_INT_DROPPED_MASK             0x00001000u
#define DOF_INT_INVALID_CONFIG_SHIFT     13u
#define DOF_INT_INVALID_CONFIG_MASK      0x00002000u
#define DOF_INT_AXI_ERROR_SHIFT          14u
#define DOF_INT_AXI_ERROR_MASK           0x00004000u
#define DOF_INT_ERROR_MASK               0x00007f00u
#define DOF_INT_ALL_MASK                 0x00007f03u

/* shadowed configuration */
#define DOF_FRAME_SIZE_OFFSET            0x080u
#define DOF_FRAME_SIZE_WIDTH_SHIFT       0u
#define DOF_FRAME_SIZE_WIDTH_MASK        0x00000fffu
#define DOF_FRAME_SIZE_HEIGHT_SHIFT      16u
#define DOF_FRAME_SIZE_HEIGHT_MASK       0x0fff0000u

#define DOF_FLOW_CFG_OFFSET              0x084u
#define DOF_FLOW_CFG_LEVELS_SHIFT        0u
#define DOF_FLOW_CFG_LEVELS_MASK         0x00000007u
#define DOF_FLOW_CFG_WINDOW_SHIFT        4u
#define DOF_FLOW_CFG_WINDOW_MASK         0x00000030u
#define DOF_FLOW_CFG_ITERATIONS_SHIFT    8u
#define DOF_FLOW_CFG_ITERATIONS_MASK     0x00000300u
#define DOF_FLOW_CFG_INPUT_12BIT_SHIFT   12u
#define DOF_FLOW_CFG_INPUT_12BIT_MASK    0x00001000u
#define DOF_FLOW_CFG_MEDIAN_EN_SHIFT     13u
#define DOF_FLOW_CFG_MEDIAN_EN_MASK      0x00002000u
#define DOF_FLOW_CFG_PRIOR_ENABLE_SHIFT  14u
#define DOF_FLOW_CFG_PRIOR_ENABLE_MASK   0x00004000u
#define DOF_FLOW_CFG_CONF_THRESHOLD_SHIFT 16u
#define DOF_FLOW_CFG_CONF_THRESHOLD_MASK 0x00ff0000u

#define DOF_WINDOW_5                     0u
#define DOF_WINDOW_7                     1u
#define DOF_WINDOW_9                     2u
#define DOF_WINDOW_11                    3u

#define DOF_ROW_IRQ_OFFSET               0x088u
#define DOF_ROW_IRQ_INTERVAL_SHIFT       0u
#define DOF_ROW_IRQ_INTERVAL_MASK        0x00000fffu

/* 40-bit bases: bits 5:0 of LO and bits 31:8 of HI read as zero */
#define DOF_PYR_BASE0_LO_OFFSET          0x090u
#define DOF_PYR_BASE0_HI_OFFSET          0x094u
#define DOF_PYR_BASE1_LO_OFFSET          0x098u
#define DOF_PYR_BASE1_HI_OFFSET          0x09cu
#define DOF_PYR_BASE_LO_OFFSET(buffer)   (0x090u + 8u * (buffer))
#define DOF_PYR_BASE_HI_OFFSET(buffer)   (0x094u + 8u * (buffer))
#define DOF_FLOW_BASE_LO_OFFSET          0x0a0u
#define DOF_FLOW_BASE_HI_OFFSET          0x0a4u
#define DOF_FLOW_PITCH_OFFSET            0x0a8u
#define DOF_SRC_BASE_LO_OFFSET           0x0b0u
#define DOF_SRC_BASE_HI_OFFSET           0x0b4u
#define DOF_SRC_PITCH_OFFSET             0x0b8u
#define DOF_BASE_LO_MASK                 0xffffffc0u
#define DOF_BASE_HI_MASK                 0x000000ffu
#define DOF_PITCH_MASK                   0x0000ffc0u

/* per level, valid for level < MAX_LEVELS */
#define DOF_PYR_OFFSET_OFFSET(level)     (0x0c0u + 4u * (level))
#define DOF_PYR_OFFSET_MASK              0xffffffc0u
#define DOF_PYR_PITCH_OFFSET(level)      (0x0e0u + 4u * (level))

/* prior map, at the same offset in both pyramid buffers */
#define DOF_PRIOR_OFFSET_OFFSET          0x200u
#define DOF_PRIOR_OFFSET_MASK            0xffffffc0u
#define DOF_PRIOR_PITCH_OFFSET           0x204u

/* statistics, tile = 8 * tile_row + tile_column */
#define DOF_TILE_MEAN_OFFSET(tile)       (0x100u + 4u * (tile))
#define DOF_TILE_MEAN_X_SHIFT            0u
#define DOF_TILE_MEAN_X_MASK             0x0000ffffu
#define DOF_TILE_MEAN_Y_SHIFT            16u
#define DOF_TILE_MEAN_Y_MASK             0xffff0000u
#define DOF_TILES                        64u

/* flow word in DRAM */
#define DOF_FLOW_X_SHIFT                 0u
#define DOF_FLOW_X_MASK                  0x00001fffu
#define DOF_FLOW_Y_SHIFT                 13u
#define DOF_FLOW_Y_MASK                  0x00ffe000u
#define DOF_FLOW_CONF_SHIFT              24u
#define DOF_FLOW_CONF_MASK               0xff000000u

/* prior word in DRAM, 1/64 px of the coarsest level */
#define DOF_PRIOR_X_SHIFT                0u
#define DOF_PRIOR_X_MASK                 0x0000ffffu
#define DOF_PRIOR_Y_SHIFT                16u
#define DOF_PRIOR_Y_MASK                 0xffff0000u

#endif
