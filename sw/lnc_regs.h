/* Lancelet-CRI register block: byte offsets in the APB window, fields and reset values */
#ifndef LNC_REGS_H
#define LNC_REGS_H

/* Reset values are those of the default build (8 nodes, 2 homes, I/O stop, 8 frames). */

#define LNC_REGS_WINDOW_BYTES 0x1000u

/* Identification */
#define LNC_REGS_ID                          0x000u
#define LNC_REGS_ID_RESET                    0x4c4e4352u

#define LNC_REGS_VERSION                     0x004u
#define LNC_REGS_VERSION_MINOR_SHIFT         0u
#define LNC_REGS_VERSION_MINOR_MASK          0x0000ffffu
#define LNC_REGS_VERSION_MAJOR_SHIFT         16u
#define LNC_REGS_VERSION_MAJOR_MASK          0xffff0000u
#define LNC_REGS_VERSION_RESET               0x00010001u

#define LNC_REGS_BUILD                       0x008u
#define LNC_REGS_BUILD_NODES_SHIFT           0u
#define LNC_REGS_BUILD_NODES_MASK            0x0000000fu
#define LNC_REGS_BUILD_HOMES_SHIFT           4u
#define LNC_REGS_BUILD_HOMES_MASK            0x000000f0u
#define LNC_REGS_BUILD_FRAMES_SHIFT          8u
#define LNC_REGS_BUILD_FRAMES_MASK           0x00000f00u
#define LNC_REGS_BUILD_IO_PRESENT_SHIFT      12u
#define LNC_REGS_BUILD_IO_PRESENT_MASK       0x00001000u
#define LNC_REGS_BUILD_RESET                 0x00001828u

/* Run-time configuration */
#define LNC_REGS_CONFIG                      0x010u
#define LNC_REGS_CONFIG_RETRY_LIMIT_SHIFT    0u
#define LNC_REGS_CONFIG_RETRY_LIMIT_MASK     0x0000001fu
#define LNC_REGS_CONFIG_RESV_WINDOW_SHIFT    8u
#define LNC_REGS_CONFIG_RESV_WINDOW_MASK     0x0000ff00u
#define LNC_REGS_CONFIG_FILTER_ENABLE_SHIFT  16u
#define LNC_REGS_CONFIG_FILTER_ENABLE_MASK   0x00010000u
#define LNC_REGS_CONFIG_RESET                0x00012006u

#define LNC_REGS_FILL_TIMEOUT                0x014u
#define LNC_REGS_FILL_TIMEOUT_CYCLES_SHIFT   0u
#define LNC_REGS_FILL_TIMEOUT_CYCLES_MASK    0x0000ffffu
#define LNC_REGS_FILL_TIMEOUT_RESET          0x00001000u

#define LNC_REGS_COUNTER_CONTROL             0x018u
#define LNC_REGS_COUNTER_CONTROL_ENABLE_SHIFT 0u
#define LNC_REGS_COUNTER_CONTROL_ENABLE_MASK 0x00000001u
#define LNC_REGS_COUNTER_CONTROL_CLEAR_SHIFT 1u
#define LNC_REGS_COUNTER_CONTROL_CLEAR_MASK  0x00000002u
#define LNC_REGS_COUNTER_CONTROL_RESET       0x00000001u

#define LNC_REGS_HOME_INIT                   0x01cu
#define LNC_REGS_HOME_INIT_DONE_SHIFT        0u
#define LNC_REGS_HOME_INIT_DONE_MASK         0x00000003u
#define LNC_REGS_HOME_INIT_RESET             0x00000000u

/* Errors and interrupt (ERROR_IRQ_ENABLE uses the ERROR_STATUS layout) */
#define LNC_REGS_ERROR_STATUS                0x020u
#define LNC_REGS_ERROR_PARITY_MASK           0x00000001u
#define LNC_REGS_ERROR_FILL_TIMEOUT_MASK     0x00000002u
#define LNC_REGS_ERROR_BAD_RESPONSE_MASK     0x00000004u
#define LNC_REGS_ERROR_UNMATCHED_BLOCK_MASK  0x00000008u
#define LNC_REGS_ERROR_HOME_READ_SHIFT       4u
#define LNC_REGS_ERROR_HOME_READ_MASK        0x00000030u
#define LNC_REGS_ERROR_HOME_WRITE_SHIFT      6u
#define LNC_REGS_ERROR_HOME_WRITE_MASK       0x000000c0u
#define LNC_REGS_ERROR_DMA_DECODE_MASK       0x00000100u
#define LNC_REGS_ERROR_DMA_SLAVE_MASK        0x00000200u
#define LNC_REGS_ERROR_ALL_MASK              0x000003ffu
#define LNC_REGS_ERROR_STATUS_RESET          0x00000000u

#define LNC_REGS_ERROR_IRQ_ENABLE            0x024u
#define LNC_REGS_ERROR_IRQ_ENABLE_RESET      0x00000000u

#define LNC_REGS_PARITY_RECORD               0x028u
#define LNC_REGS_PARITY_RECORD_FRAME_SHIFT   0u
#define LNC_REGS_PARITY_RECORD_FRAME_MASK    0x00000007u
#define LNC_REGS_PARITY_RECORD_RESET         0x00000000u

/* h is the home number, 0 or 1 */
#define LNC_REGS_HOME_ERROR_ADDR_LO(h)       (0x030u + 0x8u * (h))
#define LNC_REGS_HOME_ERROR_ADDR_HI(h)       (0x034u + 0x8u * (h))
#define LNC_REGS_HOME_ERROR_ADDR_HI_ADDR_SHIFT  0u
#define LNC_REGS_HOME_ERROR_ADDR_HI_ADDR_MASK   0x000000ffu
#define LNC_REGS_HOME_ERROR_ADDR_HI_WRITE_SHIFT 16u
#define LNC_REGS_HOME_ERROR_ADDR_HI_WRITE_MASK  0x00010000u
#define LNC_REGS_HOME_ERROR_ADDR_RESET       0x00000000u

/* Power control, bit n of each field for node n */
#define LNC_REGS_POWER_REQUEST               0x040u
#define LNC_REGS_POWER_REQUEST_DOWN_SHIFT    0u
#define LNC_REGS_POWER_REQUEST_DOWN_MASK     0x000000ffu
#define LNC_REGS_POWER_REQUEST_NODE_RESET_SHIFT 8u
#define LNC_REGS_POWER_REQUEST_NODE_RESET_MASK  0x0000ff00u
#define LNC_REGS_POWER_REQUEST_RESET         0x00000000u

#define LNC_REGS_POWER_STATUS                0x044u
#define LNC_REGS_POWER_STATUS_DRAINED_SHIFT  0u
#define LNC_REGS_POWER_STATUS_DRAINED_MASK   0x000000ffu
#define LNC_REGS_POWER_STATUS_FLUSHED_SHIFT  8u
#define LNC_REGS_POWER_STATUS_FLUSHED_MASK   0x0000ff00u
#define LNC_REGS_POWER_STATUS_WINDOWS_CLOSED_SHIFT 16u
#define LNC_REGS_POWER_STATUS_WINDOWS_CLOSED_MASK  0x00ff0000u
#define LNC_REGS_POWER_STATUS_COLD_DONE_SHIFT 24u
#define LNC_REGS_POWER_STATUS_COLD_DONE_MASK 0xff000000u
#define LNC_REGS_POWER_STATUS_RESET          0x00000000u

#define LNC_REGS_POWER_STATE                 0x048u
#define LNC_REGS_POWER_STATE_SHIFT(n)        (4u * (n))
#define LNC_REGS_POWER_STATE_MASK(n)         (0xfu << (4u * (n)))
#define LNC_REGS_POWER_STATE_ON              0u
#define LNC_REGS_POWER_STATE_DRAINING        1u
#define LNC_REGS_POWER_STATE_FLUSHING        2u
#define LNC_REGS_POWER_STATE_OFF             3u
#define LNC_REGS_POWER_STATE_WAKING          4u
#define LNC_REGS_POWER_STATE_RESET           0x00000000u

/* POWER_IRQ_ENABLE uses the POWER_EVENT layout */
#define LNC_REGS_POWER_EVENT                 0x04cu
#define LNC_REGS_POWER_EVENT_OFF_SHIFT       0u
#define LNC_REGS_POWER_EVENT_OFF_MASK        0x000000ffu
#define LNC_REGS_POWER_EVENT_ON_SHIFT        8u
#define LNC_REGS_POWER_EVENT_ON_MASK         0x0000ff00u
#define LNC_REGS_POWER_EVENT_RESET           0x00000000u

#define LNC_REGS_POWER_IRQ_ENABLE            0x050u
#define LNC_REGS_POWER_IRQ_ENABLE_RESET      0x00000000u

/* Counters: 32 bits, saturating at LNC_REGS_COUNTER_MAX, reset 0, a write loads them */
#define LNC_REGS_COUNTER_MAX                 0xffffffffu

#define LNC_REGS_PARITY_ERRORS               0x080u
#define LNC_REGS_FILL_TIMEOUTS               0x084u
#define LNC_REGS_BAD_RESPONSES               0x088u
#define LNC_REGS_UNMATCHED_BLOCKS            0x08cu

#define LNC_REGS_PROBE_SLOTS                 0x0c0u
#define LNC_REGS_PROBE_BUSY                  0x0c4u
#define LNC_REGS_NOTICE_BUSY                 0x0c8u
#define LNC_REGS_BLOCK_SLOTS                 0x0ccu
#define LNC_REGS_BLOCK_BUSY                  0x0d0u
#define LNC_REGS_GRANT_CHANGES               0x0d4u
#define LNC_REGS_BLOCK_GRANT_CHANGES         0x0d8u

#define LNC_REGS_DMA_READ_LINES              0x0e0u
#define LNC_REGS_DMA_WRITE_LINES             0x0e4u

#define LNC_REGS_HOME_NACKS(h)               (0x0f0u + 0x4u * (h))

/* n is the node number, 0 to 7 */
#define LNC_REGS_NODE_BASE(n)                (0x100u + 0x20u * (n))
#define LNC_REGS_NODE_PROBES_SEEN(n)         (LNC_REGS_NODE_BASE(n) + 0x00u)
#define LNC_REGS_NODE_BANK_READS(n)          (LNC_REGS_NODE_BASE(n) + 0x04u)
#define LNC_REGS_NODE_NACKS_SENT(n)          (LNC_REGS_NODE_BASE(n) + 0x08u)
#define LNC_REGS_NODE_NACKS_RECEIVED(n)      (LNC_REGS_NODE_BASE(n) + 0x0cu)
#define LNC_REGS_NODE_REISSUES(n)            (LNC_REGS_NODE_BASE(n) + 0x10u)
#define LNC_REGS_NODE_MAX_REISSUES(n)        (LNC_REGS_NODE_BASE(n) + 0x14u)
#define LNC_REGS_NODE_COMPLETIONS(n)         (LNC_REGS_NODE_BASE(n) + 0x18u)
#define LNC_REGS_NODE_C2C_FILLS(n)           (LNC_REGS_NODE_BASE(n) + 0x1cu)
#define LNC_REGS_NODE_MAX_REISSUES_MASK      0x0000001fu

/* h is the home number, 0 or 1 */
#define LNC_REGS_HOME_BASE(h)                (0x200u + 0x40u * (h))
#define LNC_REGS_HOME_READS(h)               (LNC_REGS_HOME_BASE(h) + 0x00u)
#define LNC_REGS_HOME_WRITE_BACKS(h)         (LNC_REGS_HOME_BASE(h) + 0x04u)
#define LNC_REGS_HOME_NOTICES(h)             (LNC_REGS_HOME_BASE(h) + 0x08u)
#define LNC_REGS_HOME_DMA_WRITES(h)          (LNC_REGS_HOME_BASE(h) + 0x0cu)
#define LNC_REGS_HOME_STATE_HITS(h)          (LNC_REGS_HOME_BASE(h) + 0x10u)
#define LNC_REGS_HOME_STATE_MISSES(h)        (LNC_REGS_HOME_BASE(h) + 0x14u)
#define LNC_REGS_HOME_NACKS_STATE_MISS(h)    (LNC_REGS_HOME_BASE(h) + 0x18u)
#define LNC_REGS_HOME_NACKS_BUSY(h)          (LNC_REGS_HOME_BASE(h) + 0x1cu)
#define LNC_REGS_HOME_NACKS_FULL(h)          (LNC_REGS_HOME_BASE(h) + 0x20u)
#define LNC_REGS_HOME_NACKS_INIT(h)          (LNC_REGS_HOME_BASE(h) + 0x24u)

/* Slot occupancy summed over every stop, and on the link leaving home h */
#define LNC_REGS_STOP_PROBE_SLOTS            0x280u
#define LNC_REGS_STOP_PROBE_BUSY             0x284u
#define LNC_REGS_STOP_NOTICE_BUSY            0x288u
#define LNC_REGS_HOME_LINK_BLOCK_SLOTS(h)    (0x290u + 0x8u * (h))
#define LNC_REGS_HOME_LINK_BLOCK_BUSY(h)     (0x294u + 0x8u * (h))

/* Atomics counters of node n */
#define LNC_REGS_NODE_ATOMIC_BASE(n)         (0x300u + 0x10u * (n))
#define LNC_REGS_NODE_AMOS(n)                (LNC_REGS_NODE_ATOMIC_BASE(n) + 0x00u)
#define LNC_REGS_NODE_SC_SUCCESSES(n)        (LNC_REGS_NODE_ATOMIC_BASE(n) + 0x04u)
#define LNC_REGS_NODE_SC_FAILURES(n)         (LNC_REGS_NODE_ATOMIC_BASE(n) + 0x08u)
#define LNC_REGS_NODE_RESV_NACKS(n)          (LNC_REGS_NODE_ATOMIC_BASE(n) + 0x0cu)

#endif
