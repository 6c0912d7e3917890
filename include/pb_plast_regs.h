/* ============================================================================
 * pb_plast_regs.h : plasticity engine registers and table windows
 * ============================================================================ */

#ifndef PB_PLAST_REGS_H
#define PB_PLAST_REGS_H

/* ============================================================================
 * Sizes
 * ============================================================================ */
#define PB_PLAST_NUM_AXONS              4096u
#define PB_PLAST_NUM_NEURONS            2048u
#define PB_PLAST_NUM_ROWS               16384u
#define PB_PLAST_NUM_SYNAPSES           65536u
#define PB_PLAST_MAX_COUNT              16384u
#define PB_PLAST_NUM_ERRORS             8u
#define PB_PLAST_SLOT_BYTES             4u
#define PB_PLAST_ID_VALUE               0x50500100u

/* Byte address of synapse slot i in the external memory */
#define PB_PLAST_SLOT_INDEX(base, k)    (((base) + (k)) & (PB_PLAST_NUM_SYNAPSES - 1u))
#define PB_PLAST_SLOT_ADDR(syn_addr, i) ((syn_addr) + PB_PLAST_SLOT_BYTES * (i))

/* ============================================================================
 * APB register offsets
 * ============================================================================ */
#define PB_PLAST_REG_ID                 0x00000u
#define PB_PLAST_REG_CTRL               0x00004u
#define PB_PLAST_REG_STATUS             0x00008u
#define PB_PLAST_REG_ERROR              0x0000Cu
#define PB_PLAST_REG_STEP               0x00010u
#define PB_PLAST_REG_STEP_CYCLES        0x00014u
#define PB_PLAST_REG_MODULATOR          0x00018u
#define PB_PLAST_REG_RULE_TRACE         0x00020u
#define PB_PLAST_REG_RULE_ELIG          0x00024u
#define PB_PLAST_REG_RULE_WEIGHT        0x00028u
#define PB_PLAST_REG_PLASTIC_BASE       0x00030u
#define PB_PLAST_REG_PLASTIC_COUNT      0x00034u
#define PB_PLAST_REG_SYN_ADDR           0x00038u

#define PB_PLAST_REG_CNT_PRE            0x00040u
#define PB_PLAST_REG_CNT_POST           0x00044u
#define PB_PLAST_REG_CNT_UPDATES        0x00048u
#define PB_PLAST_REG_CNT_WRITES         0x0004Cu
#define PB_PLAST_REG_CNT_STEPS          0x00050u

/* Error counter e, e = bit number in ERROR */
#define PB_PLAST_REG_CNT_ERR_BASE       0x00060u
#define PB_PLAST_REG_CNT_ERR_STRIDE     4u
#define PB_PLAST_REG_CNT_ERR(e)         (PB_PLAST_REG_CNT_ERR_BASE + PB_PLAST_REG_CNT_ERR_STRIDE * (e))

#define PB_PLAST_REG_CNT_ERR_LATE           0x00060u
#define PB_PLAST_REG_CNT_ERR_OUT_OF_WINDOW  0x00064u
#define PB_PLAST_REG_CNT_ERR_STEP_PROTOCOL  0x00068u
#define PB_PLAST_REG_CNT_ERR_AXI_READ       0x0006Cu
#define PB_PLAST_REG_CNT_ERR_AXI_WRITE      0x00070u
#define PB_PLAST_REG_CNT_ERR_STRAY          0x00074u
#define PB_PLAST_REG_CNT_ERR_BUS_RESET      0x00078u
#define PB_PLAST_REG_CNT_ERR_APB            0x0007Cu

/* ============================================================================
 * Table windows
 * ============================================================================ */
#define PB_PLAST_WIN_X_BASE             0x10000u
#define PB_PLAST_WIN_X_STRIDE           4u
#define PB_PLAST_WIN_X_ADDR(a)          (PB_PLAST_WIN_X_BASE + PB_PLAST_WIN_X_STRIDE * (a))

#define PB_PLAST_WIN_Y_BASE             0x18000u
#define PB_PLAST_WIN_Y_STRIDE           4u
#define PB_PLAST_WIN_Y_ADDR(n)          (PB_PLAST_WIN_Y_BASE + PB_PLAST_WIN_Y_STRIDE * (n))

/* A ROW write only stages a and n, and the ELIG write of row k commits them */
#define PB_PLAST_WIN_PTAB_BASE          0x20000u
#define PB_PLAST_WIN_PTAB_STRIDE        8u
#define PB_PLAST_WIN_PTAB_ROW_OFFSET    0x0u
#define PB_PLAST_WIN_PTAB_ELIG_OFFSET   0x4u
#define PB_PLAST_WIN_PTAB_ADDR(k)       (PB_PLAST_WIN_PTAB_BASE + PB_PLAST_WIN_PTAB_STRIDE * (k))
#define PB_PLAST_WIN_PTAB_ROW(k)        (PB_PLAST_WIN_PTAB_ADDR(k) + PB_PLAST_WIN_PTAB_ROW_OFFSET)
#define PB_PLAST_WIN_PTAB_ELIG(k)       (PB_PLAST_WIN_PTAB_ADDR(k) + PB_PLAST_WIN_PTAB_ELIG_OFFSET)

/* ============================================================================
 * Register fields
 * ============================================================================ */

/* CTRL, CLEAR and COUNTER_CLEAR read as zero */
#define PB_PLAST_CTRL_ENABLE_SHIFT          0
#define PB_PLAST_CTRL_ENABLE_MASK           0x00000001u
#define PB_PLAST_CTRL_LEARN_SHIFT           1
#define PB_PLAST_CTRL_LEARN_MASK            0x00000002u
#define PB_PLAST_CTRL_CLEAR_SHIFT           2
#define PB_PLAST_CTRL_CLEAR_MASK            0x00000004u
#define PB_PLAST_CTRL_COUNTER_CLEAR_SHIFT   3
#define PB_PLAST_CTRL_COUNTER_CLEAR_MASK    0x00000008u

/* STATUS, reset value 0x1 */
#define PB_PLAST_STATUS_IDLE_SHIFT          0
#define PB_PLAST_STATUS_IDLE_MASK           0x00000001u
#define PB_PLAST_STATUS_STEPPING_SHIFT      1
#define PB_PLAST_STATUS_STEPPING_MASK       0x00000002u
#define PB_PLAST_STATUS_CLEARING_SHIFT      2
#define PB_PLAST_STATUS_CLEARING_MASK       0x00000004u
#define PB_PLAST_STATUS_WB_BUSY_SHIFT       3
#define PB_PLAST_STATUS_WB_BUSY_MASK        0x00000008u
#define PB_PLAST_STATUS_PHASE_SHIFT         4
#define PB_PLAST_STATUS_PHASE_MASK          0x00000070u
#define PB_PLAST_STATUS_RESET               0x00000001u

/* STATUS.PHASE values */
#define PB_PLAST_PHASE_IDLE                 0u
#define PB_PLAST_PHASE_DRAIN                1u
#define PB_PLAST_PHASE_SWEEP                2u
#define PB_PLAST_PHASE_TRACE                3u
#define PB_PLAST_PHASE_DONE                 4u
#define PB_PLAST_PHASE_CLEAR                5u

/* ERROR, write one to clear */
#define PB_PLAST_ERROR_LATE_SHIFT           0
#define PB_PLAST_ERROR_LATE_MASK            0x00000001u
#define PB_PLAST_ERROR_OUT_OF_WINDOW_SHIFT  1
#define PB_PLAST_ERROR_OUT_OF_WINDOW_MASK   0x00000002u
#define PB_PLAST_ERROR_STEP_PROTOCOL_SHIFT  2
#define PB_PLAST_ERROR_STEP_PROTOCOL_MASK   0x00000004u
#define PB_PLAST_ERROR_AXI_READ_SHIFT       3
#define PB_PLAST_ERROR_AXI_READ_MASK        0x00000008u
#define PB_PLAST_ERROR_AXI_WRITE_SHIFT      4
#define PB_PLAST_ERROR_AXI_WRITE_MASK       0x00000010u
#define PB_PLAST_ERROR_STRAY_SHIFT          5
#define PB_PLAST_ERROR_STRAY_MASK           0x00000020u
#define PB_PLAST_ERROR_BUS_RESET_SHIFT      6
#define PB_PLAST_ERROR_BUS_RESET_MASK       0x00000040u
#define PB_PLAST_ERROR_APB_SHIFT            7
#define PB_PLAST_ERROR_APB_MASK             0x00000080u
#define PB_PLAST_ERROR_ALL_MASK             0x000000FFu

/* STEP */
#define PB_PLAST_STEP_N_SHIFT               0
#define PB_PLAST_STEP_N_MASK                0x0000FFFFu

/* MODULATOR, two's complement */
#define PB_PLAST_MODULATOR_M_SHIFT          0
#define PB_PLAST_MODULATOR_M_MASK           0x000000FFu

/* RULE_TRACE */
#define PB_PLAST_RULE_TRACE_DX_SHIFT        0
#define PB_PLAST_RULE_TRACE_DX_MASK         0x000000FFu
#define PB_PLAST_RULE_TRACE_XI_SHIFT        8
#define PB_PLAST_RULE_TRACE_XI_MASK         0x0000FF00u
#define PB_PLAST_RULE_TRACE_DY_SHIFT        16
#define PB_PLAST_RULE_TRACE_DY_MASK         0x00FF0000u
#define PB_PLAST_RULE_TRACE_YI_SHIFT        24
#define PB_PLAST_RULE_TRACE_YI_MASK         0xFF000000u

/* RULE_ELIG */
#define PB_PLAST_RULE_ELIG_DE_SHIFT         0
#define PB_PLAST_RULE_ELIG_DE_MASK          0x00000FFFu
#define PB_PLAST_RULE_ELIG_AP_SHIFT         16
#define PB_PLAST_RULE_ELIG_AP_MASK          0x00FF0000u
#define PB_PLAST_RULE_ELIG_AM_SHIFT         24
#define PB_PLAST_RULE_ELIG_AM_MASK          0xFF000000u

/* RULE_WEIGHT, WMIN and WMAX two's complement */
#define PB_PLAST_RULE_WEIGHT_LR_SHIFT_SHIFT 0
#define PB_PLAST_RULE_WEIGHT_LR_SHIFT_MASK  0x0000000Fu
#define PB_PLAST_RULE_WEIGHT_WMIN_SHIFT     8
#define PB_PLAST_RULE_WEIGHT_WMIN_MASK      0x0000FF00u
#define PB_PLAST_RULE_WEIGHT_WMAX_SHIFT     16
#define PB_PLAST_RULE_WEIGHT_WMAX_MASK      0x00FF0000u
#define PB_PLAST_RULE_WEIGHT_RESET          0x007F8000u

/* Window */
#define PB_PLAST_PLASTIC_BASE_SHIFT         0
#define PB_PLAST_PLASTIC_BASE_MASK          0x0000FFFFu
#define PB_PLAST_PLASTIC_COUNT_SHIFT        0
#define PB_PLAST_PLASTIC_COUNT_MASK         0x00007FFFu
#define PB_PLAST_SYN_ADDR_MASK              0xFFFFFFFCu

/* ============================================================================
 * Table window words
 * ============================================================================ */

/* X[a] and Y[n] */
#define PB_PLAST_TRACE_SHIFT                0
#define PB_PLAST_TRACE_MASK                 0x000000FFu

/* PTAB[k].ROW */
#define PB_PLAST_ROW_AXON_SHIFT             0
#define PB_PLAST_ROW_AXON_MASK              0x00000FFFu
#define PB_PLAST_ROW_NEURON_SHIFT           12
#define PB_PLAST_ROW_NEURON_MASK            0x007FF000u

/* PTAB[k].ELIG, two's complement, bits [31:16] read as zero */
#define PB_PLAST_ELIG_SHIFT                 0
#define PB_PLAST_ELIG_MASK                  0x0000FFFFu

/* ============================================================================
 * External memory and stream beats
 * ============================================================================ */

/* Weight field of a 32-bit synapse slot, two's complement */
#define PB_PLAST_SLOT_WEIGHT_SHIFT          15
#define PB_PLAST_SLOT_WEIGHT_MASK           0x007F8000u

/* Pre beat, the neuron engine's event format */
#define PB_PLAST_PRE_AXON_SHIFT             0
#define PB_PLAST_PRE_AXON_MASK              0x00000FFFu
#define PB_PLAST_PRE_TAG_SHIFT              16
#define PB_PLAST_PRE_TAG_MASK               0xFFFF0000u

/* Post beat, the neuron engine's spike format */
#define PB_PLAST_POST_NEURON_SHIFT          0
#define PB_PLAST_POST_NEURON_MASK           0x000007FFu
#define PB_PLAST_POST_STEP_SHIFT            16
#define PB_PLAST_POST_STEP_MASK             0xFFFF0000u

#endif /* PB_PLAST_REGS_H */
