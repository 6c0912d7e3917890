/* ============================================================================
 * pb_mesh_regs.h : mesh spike router registers and table windows
 * ============================================================================ */

#ifndef PB_MESH_REGS_H
#define PB_MESH_REGS_H

/* ============================================================================
 * Sizes
 * ============================================================================ */
#define PB_MESH_MAX_DIM                 8u
#define PB_MESH_MAX_TILES               64u
#define PB_MESH_NUM_NEURONS             2048u
#define PB_MESH_NUM_RECORDS             4096u
#define PB_MESH_MAX_COUNT               255u
#define PB_MESH_NUM_ERRORS              7u
#define PB_MESH_LINK_DEPTH              8u

/* Mask bit of tile (x, y) */
#define PB_MESH_TILE_INDEX(x, y, mesh_x) ((y) * (mesh_x) + (x))
#define PB_MESH_TILE_BIT(x, y, mesh_x)   (1ull << PB_MESH_TILE_INDEX(x, y, mesh_x))

/* Port order of STATUS.SEEN, STATUS.SENT and STATUS.LIVE */
#define PB_MESH_PORT_NORTH              0u
#define PB_MESH_PORT_EAST               1u
#define PB_MESH_PORT_SOUTH              2u
#define PB_MESH_PORT_WEST               3u
#define PB_MESH_PORT_LOCAL              4u

/* ============================================================================
 * APB register offsets
 * ============================================================================ */
#define PB_MESH_REG_CTRL                0x00000u
#define PB_MESH_REG_STEP                0x00004u
#define PB_MESH_REG_STOP                0x00008u
#define PB_MESH_REG_STATUS              0x0000Cu
#define PB_MESH_REG_ERROR               0x00010u
#define PB_MESH_REG_CONFIG              0x00014u

#define PB_MESH_REG_CNT_SPIKES          0x00020u
#define PB_MESH_REG_CNT_FLITS_INJECTED  0x00024u
#define PB_MESH_REG_CNT_EVENTS_EJECTED  0x00028u
#define PB_MESH_REG_CNT_EVENTS_SUNK     0x0002Cu
#define PB_MESH_REG_CNT_FLITS_N         0x00030u
#define PB_MESH_REG_CNT_FLITS_E         0x00034u
#define PB_MESH_REG_CNT_FLITS_S         0x00038u
#define PB_MESH_REG_CNT_FLITS_W         0x0003Cu
#define PB_MESH_REG_CNT_MARKERS         0x00040u
#define PB_MESH_REG_CNT_DROPPED         0x00044u
#define PB_MESH_REG_CNT_BARRIERS        0x00048u
#define PB_MESH_REG_CNT_BARRIER_CYCLES  0x0004Cu

/* Flits sent on link output p, p in north, east, south, west order */
#define PB_MESH_REG_CNT_FLITS(p)        (PB_MESH_REG_CNT_FLITS_N + 4u * (p))

/* Error counter e, e = bit number in ERROR */
#define PB_MESH_REG_CNT_ERR_BASE        0x00060u
#define PB_MESH_REG_CNT_ERR_STRIDE      4u
#define PB_MESH_REG_CNT_ERR(e)          (PB_MESH_REG_CNT_ERR_BASE + PB_MESH_REG_CNT_ERR_STRIDE * (e))

#define PB_MESH_REG_CNT_ERR_ROUTE          0x00060u
#define PB_MESH_REG_CNT_ERR_MASK_RANGE     0x00064u
#define PB_MESH_REG_CNT_ERR_BARRIER_STEP   0x00068u
#define PB_MESH_REG_CNT_ERR_STEP_PROTOCOL  0x0006Cu
#define PB_MESH_REG_CNT_ERR_SPIKE_STEP     0x00070u
#define PB_MESH_REG_CNT_ERR_EMPTY_MASK     0x00074u
#define PB_MESH_REG_CNT_ERR_ZERO_COUNT     0x00078u

/* ============================================================================
 * Table windows
 * ============================================================================ */
#define PB_MESH_WIN_NEURON_BASE             0x08000u
#define PB_MESH_WIN_NEURON_STRIDE           4u
#define PB_MESH_WIN_NEURON_ADDR(n)          (PB_MESH_WIN_NEURON_BASE + PB_MESH_WIN_NEURON_STRIDE * (n))

#define PB_MESH_WIN_RECORD_BASE             0x10000u
#define PB_MESH_WIN_RECORD_STRIDE           16u
#define PB_MESH_WIN_RECORD_MASK_LO_OFFSET   0x0u
#define PB_MESH_WIN_RECORD_MASK_HI_OFFSET   0x4u
#define PB_MESH_WIN_RECORD_AXON_OFFSET      0x8u
#define PB_MESH_WIN_RECORD_ADDR(r)          (PB_MESH_WIN_RECORD_BASE + PB_MESH_WIN_RECORD_STRIDE * (r))
#define PB_MESH_WIN_RECORD_MASK_LO(r)       (PB_MESH_WIN_RECORD_ADDR(r) + PB_MESH_WIN_RECORD_MASK_LO_OFFSET)
#define PB_MESH_WIN_RECORD_MASK_HI(r)       (PB_MESH_WIN_RECORD_ADDR(r) + PB_MESH_WIN_RECORD_MASK_HI_OFFSET)
#define PB_MESH_WIN_RECORD_AXON(r)          (PB_MESH_WIN_RECORD_ADDR(r) + PB_MESH_WIN_RECORD_AXON_OFFSET)

/* ============================================================================
 * Register fields
 * ============================================================================ */

/* CTRL */
#define PB_MESH_CTRL_RUN_SHIFT          0
#define PB_MESH_CTRL_RUN_MASK           0x00000001u
#define PB_MESH_CTRL_TILE_EN_SHIFT      1
#define PB_MESH_CTRL_TILE_EN_MASK       0x00000002u
#define PB_MESH_CTRL_FLUSH_SHIFT        2
#define PB_MESH_CTRL_FLUSH_MASK         0x00000004u

/* STEP */
#define PB_MESH_STEP_S_SHIFT            0
#define PB_MESH_STEP_S_MASK             0x0000FFFFu

/* STOP */
#define PB_MESH_STOP_STEP_SHIFT         0
#define PB_MESH_STOP_STEP_MASK          0x0000FFFFu
#define PB_MESH_STOP_ENABLE_SHIFT       31
#define PB_MESH_STOP_ENABLE_MASK        0x80000000u

/* STATUS, reset value 0x41, and SENT reads one for an edge output */
#define PB_MESH_STATUS_ARMED_SHIFT          0
#define PB_MESH_STATUS_ARMED_MASK           0x00000001u
#define PB_MESH_STATUS_STEP_REQ_SHIFT       1
#define PB_MESH_STATUS_STEP_REQ_MASK        0x00000002u
#define PB_MESH_STATUS_STEP_DONE_SHIFT      2
#define PB_MESH_STATUS_STEP_DONE_MASK       0x00000004u
#define PB_MESH_STATUS_BUSY_SHIFT           3
#define PB_MESH_STATUS_BUSY_MASK            0x00000008u
#define PB_MESH_STATUS_STEP_TILE_EN_SHIFT   4
#define PB_MESH_STATUS_STEP_TILE_EN_MASK    0x00000010u
#define PB_MESH_STATUS_MARKER_PENDING_SHIFT 5
#define PB_MESH_STATUS_MARKER_PENDING_MASK  0x00000020u
#define PB_MESH_STATUS_EMPTY_SHIFT          6
#define PB_MESH_STATUS_EMPTY_MASK           0x00000040u
#define PB_MESH_STATUS_SEEN_SHIFT           7
#define PB_MESH_STATUS_SEEN_MASK            0x00000F80u
#define PB_MESH_STATUS_SENT_SHIFT           12
#define PB_MESH_STATUS_SENT_MASK            0x0001F000u
#define PB_MESH_STATUS_LIVE_SHIFT           17
#define PB_MESH_STATUS_LIVE_MASK            0x001E0000u
#define PB_MESH_STATUS_EVT_WAITING_SHIFT    21
#define PB_MESH_STATUS_EVT_WAITING_MASK     0x00200000u
#define PB_MESH_STATUS_RESET                0x00000041u

/* ERROR, write one to clear */
#define PB_MESH_ERROR_ROUTE_SHIFT           0
#define PB_MESH_ERROR_ROUTE_MASK            0x00000001u
#define PB_MESH_ERROR_MASK_RANGE_SHIFT      1
#define PB_MESH_ERROR_MASK_RANGE_MASK       0x00000002u
#define PB_MESH_ERROR_BARRIER_STEP_SHIFT    2
#define PB_MESH_ERROR_BARRIER_STEP_MASK     0x00000004u
#define PB_MESH_ERROR_STEP_PROTOCOL_SHIFT   3
#define PB_MESH_ERROR_STEP_PROTOCOL_MASK    0x00000008u
#define PB_MESH_ERROR_SPIKE_STEP_SHIFT      4
#define PB_MESH_ERROR_SPIKE_STEP_MASK       0x00000010u
#define PB_MESH_ERROR_EMPTY_MASK_SHIFT      5
#define PB_MESH_ERROR_EMPTY_MASK_MASK       0x00000020u
#define PB_MESH_ERROR_ZERO_COUNT_SHIFT      6
#define PB_MESH_ERROR_ZERO_COUNT_MASK       0x00000040u
#define PB_MESH_ERROR_ALL_MASK              0x0000007Fu

/* CONFIG */
#define PB_MESH_CONFIG_TILE_X_SHIFT     0
#define PB_MESH_CONFIG_TILE_X_MASK      0x00000007u
#define PB_MESH_CONFIG_TILE_Y_SHIFT     4
#define PB_MESH_CONFIG_TILE_Y_MASK      0x00000070u
#define PB_MESH_CONFIG_MESH_X_SHIFT     8
#define PB_MESH_CONFIG_MESH_X_MASK      0x00000F00u
#define PB_MESH_CONFIG_MESH_Y_SHIFT     12
#define PB_MESH_CONFIG_MESH_Y_MASK      0x0000F000u

/* ============================================================================
 * Table entries
 * ============================================================================ */

/* Neuron entry, 32-bit window word */
#define PB_MESH_NEURON_BASE_SHIFT       0
#define PB_MESH_NEURON_BASE_MASK        0x00000FFFu
#define PB_MESH_NEURON_COUNT_SHIFT      12
#define PB_MESH_NEURON_COUNT_MASK       0x000FF000u

/* Record axon word */
#define PB_MESH_RECORD_AXON_SHIFT       0
#define PB_MESH_RECORD_AXON_MASK        0x00000FFFu

/* ============================================================================
 * Stream beats
 * ============================================================================ */

/* Spike beat, from the tile */
#define PB_MESH_SPK_NEURON_SHIFT        0
#define PB_MESH_SPK_NEURON_MASK         0x000007FFu
#define PB_MESH_SPK_STEP_SHIFT          16
#define PB_MESH_SPK_STEP_MASK           0xFFFF0000u

/* Event beat, to the tile */
#define PB_MESH_EVT_AXON_SHIFT          0
#define PB_MESH_EVT_AXON_MASK           0x00000FFFu
#define PB_MESH_EVT_TAG_SHIFT           16
#define PB_MESH_EVT_TAG_MASK            0xFFFF0000u

#endif /* PB_MESH_REGS_H */
