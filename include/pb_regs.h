/* ============================================================================
 * pb_regs.h : Phoebe-SNN registers and table address map
 * ============================================================================ */

#ifndef PB_REGS_H
#define PB_REGS_H

/* ============================================================================
 * Sizes
 * ============================================================================ */
#define PB_NUM_NEURONS              2048u
#define PB_NUM_AXONS                4096u
#define PB_NUM_SYNAPSES             65536u
#define PB_NUM_SLOTS                16u
#define PB_NUM_PROFILES             16u

/* ============================================================================
 * APB register offsets
 * ============================================================================ */
#define PB_REG_ID                   0x000u
#define PB_REG_CTRL                 0x004u
#define PB_REG_STATUS               0x008u
#define PB_REG_ERROR                0x00Cu
#define PB_REG_STEP                 0x010u
#define PB_REG_PHASE_CYCLES         0x014u
#define PB_REG_CNT_ACCEPTED         0x020u
#define PB_REG_CNT_LATE             0x024u
#define PB_REG_CNT_OUT_OF_WINDOW    0x028u
#define PB_REG_CNT_RETIRED          0x02Cu
#define PB_REG_CNT_SPIKES           0x030u
#define PB_REG_CNT_STEPS            0x034u
#define PB_REG_CNT_LIST_ERRORS      0x038u

#define PB_REG_PROFILE_BASE         0x100u
#define PB_REG_PROFILE_STRIDE       8u
#define PB_REG_PROFILE_LO(k)        (PB_REG_PROFILE_BASE + PB_REG_PROFILE_STRIDE * (k))
#define PB_REG_PROFILE_HI(k)        (PB_REG_PROFILE_BASE + PB_REG_PROFILE_STRIDE * (k) + 4u)

/* ============================================================================
 * Register fields
 * ============================================================================ */

/* ID */
#define PB_ID_VALUE                 0x50420100u

/* CTRL */
#define PB_CTRL_ENABLE_SHIFT        0
#define PB_CTRL_ENABLE_MASK         0x00000001u
#define PB_CTRL_RING_CLEAR_SHIFT    1
#define PB_CTRL_RING_CLEAR_MASK     0x00000002u
#define PB_CTRL_COUNTER_CLEAR_SHIFT 2
#define PB_CTRL_COUNTER_CLEAR_MASK  0x00000004u

/* STATUS, reset value 0x2 */
#define PB_STATUS_IDLE_SHIFT            0
#define PB_STATUS_IDLE_MASK             0x00000001u
#define PB_STATUS_SWEEP_BUSY_SHIFT      1
#define PB_STATUS_SWEEP_BUSY_MASK       0x00000002u
#define PB_STATUS_STEPPING_SHIFT        2
#define PB_STATUS_STEPPING_MASK         0x00000004u
#define PB_STATUS_PHASE_SHIFT           3
#define PB_STATUS_PHASE_MASK            0x00000008u
#define PB_STATUS_PROFILE_PENDING_SHIFT 4
#define PB_STATUS_PROFILE_PENDING_MASK  0x00000010u

/* ERROR, write one to clear */
#define PB_ERROR_LATE_SHIFT             0
#define PB_ERROR_LATE_MASK              0x00000001u
#define PB_ERROR_OUT_OF_WINDOW_SHIFT    1
#define PB_ERROR_OUT_OF_WINDOW_MASK     0x00000002u
#define PB_ERROR_LIST_ERROR_SHIFT       2
#define PB_ERROR_LIST_ERROR_MASK        0x00000004u
#define PB_ERROR_RING_CLEAR_SHIFT       3
#define PB_ERROR_RING_CLEAR_MASK        0x00000008u
#define PB_ERROR_STEP_WRITE_SHIFT       4
#define PB_ERROR_STEP_WRITE_MASK        0x00000010u
#define PB_ERROR_STEP_PROTOCOL_SHIFT    5
#define PB_ERROR_STEP_PROTOCOL_MASK     0x00000020u
#define PB_ERROR_ALL_MASK               0x0000003Fu

/* STEP and PHASE_CYCLES */
#define PB_STEP_N_SHIFT                 0
#define PB_STEP_N_MASK                  0x0000FFFFu
#define PB_PHASE_CYCLES_COUNT_SHIFT     0
#define PB_PHASE_CYCLES_COUNT_MASK      0x0000FFFFu

/* PROFILE_LO[k], profile bits [31:0] */
#define PB_PROFILE_LO_DECAY_SHIFT       0
#define PB_PROFILE_LO_DECAY_MASK        0x00000FFFu
#define PB_PROFILE_LO_THRESHOLD_SHIFT   12
#define PB_PROFILE_LO_THRESHOLD_MASK    0xFFFFF000u

/* PROFILE_HI[k], profile bits [44:32] */
#define PB_PROFILE_HI_THRESHOLD_SHIFT   0
#define PB_PROFILE_HI_THRESHOLD_MASK    0x0000000Fu
#define PB_PROFILE_HI_RESET_MODE_SHIFT  4
#define PB_PROFILE_HI_RESET_MODE_MASK   0x00000010u
#define PB_PROFILE_HI_REFRAC_SHIFT      5
#define PB_PROFILE_HI_REFRAC_MASK       0x00001FE0u

/* Whole 45-bit profile */
#define PB_PROFILE_DECAY_SHIFT          0
#define PB_PROFILE_DECAY_MASK           0x000000000FFFull
#define PB_PROFILE_THRESHOLD_SHIFT      12
#define PB_PROFILE_THRESHOLD_MASK       0x000FFFFFF000ull
#define PB_PROFILE_RESET_MODE_SHIFT     36
#define PB_PROFILE_RESET_MODE_MASK      0x001000000000ull
#define PB_PROFILE_REFRAC_SHIFT         37
#define PB_PROFILE_REFRAC_MASK          0x1FE000000000ull

#define PB_RESET_MODE_ZERO              0u
#define PB_RESET_MODE_SUBTRACT          1u

/* ============================================================================
 * AXI4 table regions
 * ============================================================================ */
#define PB_AXI_AXON_BASE            0x00000u
#define PB_AXI_AXON_SIZE            0x04000u
#define PB_AXI_NEURON_BASE          0x10000u
#define PB_AXI_NEURON_SIZE          0x04000u
#define PB_AXI_RING_BASE            0x20000u
#define PB_AXI_RING_SIZE            0x10000u
#define PB_AXI_SYN_BASE             0x40000u
#define PB_AXI_SYN_SIZE             0x40000u

/* Slot address of axon a, neuron n, ring slot s and neuron n, synapse i */
#define PB_AXI_AXON_ADDR(a)         (PB_AXI_AXON_BASE + 4u * (a))
#define PB_AXI_NEURON_ADDR(n)       (PB_AXI_NEURON_BASE + 8u * (n))
#define PB_AXI_RING_ADDR(s, n)      (PB_AXI_RING_BASE + 2u * (PB_NUM_NEURONS * (s) + (n)))
#define PB_AXI_SYN_ADDR(i)          (PB_AXI_SYN_BASE + 4u * (i))

/* ============================================================================
 * Table entries
 * ============================================================================ */

/* Axon entry, 32-bit slot */
#define PB_AXON_BASE_SHIFT          0
#define PB_AXON_BASE_MASK           0x0000FFFFu
#define PB_AXON_LENGTH_SHIFT        16
#define PB_AXON_LENGTH_MASK         0x0FFF0000u

/* Synapse entry, 32-bit slot; the delay field holds the delay minus one */
#define PB_SYN_NEURON_SHIFT         0
#define PB_SYN_NEURON_MASK          0x000007FFu
#define PB_SYN_DELAY_M1_SHIFT       11
#define PB_SYN_DELAY_M1_MASK        0x00007800u
#define PB_SYN_WEIGHT_SHIFT         15
#define PB_SYN_WEIGHT_MASK          0x007F8000u
#define PB_SYN_EOL_SHIFT            23
#define PB_SYN_EOL_MASK             0x00800000u

/* Neuron state, 64-bit slot */
#define PB_NEURON_MEMBRANE_SHIFT    0
#define PB_NEURON_MEMBRANE_MASK     0x0000000000FFFFFFull
#define PB_NEURON_REFRAC_SHIFT      24
#define PB_NEURON_REFRAC_MASK       0x00000000FF000000ull
#define PB_NEURON_PROFILE_SHIFT     32
#define PB_NEURON_PROFILE_MASK      0x0000000F00000000ull

#endif /* PB_REGS_H */
