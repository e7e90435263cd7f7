/* Rillet-L2 APB register map */
#ifndef RL_REGS_H
#define RL_REGS_H

/* Identification */
#define RL_ID                     0x000u
#define RL_ID_VALUE               0x524C0100u
#define RL_ID_CODE_SHIFT          16u
#define RL_ID_CODE_MASK           0xFFFF0000u
#define RL_ID_MAJOR_SHIFT         8u
#define RL_ID_MAJOR_MASK          0x0000FF00u
#define RL_ID_MINOR_SHIFT         0u
#define RL_ID_MINOR_MASK          0x000000FFu

/* Host window */
#define RL_WIN_BASE_LO            0x010u
#define RL_WIN_BASE_HI            0x014u
#define RL_WIN_LIMIT_LO           0x018u
#define RL_WIN_LIMIT_HI           0x01Cu
#define RL_WIN_LO_ADDR_MASK       0xFFFFFF80u /* address bits 31:7 in place */
#define RL_WIN_HI_ADDR_MASK       0x000000FFu /* address bits 39:32 */
#define RL_WIN_CTRL               0x020u
#define RL_WIN_CTRL_ENABLE        0x00000001u

/* System scope status */
#define RL_GENERATION             0x024u
#define RL_GENERATION_MASK        0x0000000Fu
#define RL_SCRUB_STATUS           0x028u
#define RL_SCRUB_SWEEP_SHIFT      0u
#define RL_SCRUB_SWEEP_MASK       0x0000000Fu /* one bit per bank */
#define RL_SCRUB_ADVANCE_WAIT     0x00000100u

/* Errors: status bit n is set by an error of cause n */
#define RL_ERR_STATUS             0x030u
#define RL_ERR_MALFORMED          0x00000002u
#define RL_ERR_DRAM_READ          0x00000004u
#define RL_ERR_DRAM_WB            0x00000008u
#define RL_ERR_HOST_READ          0x00000010u
#define RL_ERR_HOST_WRITE         0x00000020u
#define RL_ERR_ALL                0x0000003Eu
#define RL_ERR_CAUSE              0x034u
#define RL_ERR_CAUSE_MASK         0x00000007u
#define RL_CAUSE_NONE             0u
#define RL_CAUSE_MALFORMED        1u
#define RL_CAUSE_DRAM_READ        2u
#define RL_CAUSE_DRAM_WB          3u
#define RL_CAUSE_HOST_READ        4u
#define RL_CAUSE_HOST_WRITE       5u
#define RL_ERR_ADDR_LO            0x038u
#define RL_ERR_ADDR_HI            0x03Cu
#define RL_ERR_ADDR_HI_MASK       0x000000FFu
#define RL_IRQ_ENABLE             0x040u

/* Counter control */
#define RL_CNT_CTRL               0x080u
#define RL_CNT_CTRL_CLEAR         0x00000001u
#define RL_CNT_CTRL_FREEZE        0x00000002u

/* 64-bit counters: read the low word first, then the high word */
#define RL_CNT_HI                 0x004u
#define RL_CNT_CYCLES             0x100u
#define RL_CNT_CU_BEATS(cu)       (0x108u + 8u * (cu))
#define RL_CNT_DRAM_R_BEATS(port) (0x128u + 8u * (port))
#define RL_CNT_DRAM_W_BEATS(port) (0x138u + 8u * (port))
#define RL_CNT_ATOMICS(bank)      (0x148u + 8u * (bank))
#define RL_RELEASE_WAIT_MAX       0x170u

#endif
