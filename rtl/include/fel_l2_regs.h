/* Felling-L2 slice register map */
#ifndef FEL_L2_REGS_H
#define FEL_L2_REGS_H

/* Offsets in bytes from the slice's APB base */
#define FEL_L2_ID                  0x000u
#define FEL_L2_SLICE               0x004u
#define FEL_L2_THRESHOLD           0x008u
#define FEL_L2_L1_PRESENT          0x00Cu
#define FEL_L2_STATUS              0x010u
#define FEL_L2_IRQ_STATUS          0x014u
#define FEL_L2_IRQ_ENABLE          0x018u
#define FEL_L2_PROTO_ERR_COUNT     0x01Cu
#define FEL_L2_FLUSH_CTRL          0x020u
#define FEL_L2_FLUSH_BASE_LO       0x024u
#define FEL_L2_FLUSH_BASE_HI       0x028u
#define FEL_L2_FLUSH_LIMIT_LO      0x02Cu
#define FEL_L2_FLUSH_LIMIT_HI      0x030u
#define FEL_L2_ECC_CORR_COUNT      0x040u
#define FEL_L2_ECC_CORR_ADDR_LO    0x044u
#define FEL_L2_ECC_CORR_ADDR_HI    0x048u
#define FEL_L2_ECC_CORR_SYND       0x04Cu
#define FEL_L2_ECC_UNCORR_COUNT    0x050u
#define FEL_L2_ECC_UNCORR_ADDR_LO  0x054u
#define FEL_L2_ECC_UNCORR_ADDR_HI  0x058u
#define FEL_L2_ECC_UNCORR_SYND     0x05Cu
#define FEL_L2_ECC_CLEAR           0x060u
#define FEL_L2_AXI_RERR_COUNT      0x064u
#define FEL_L2_AXI_BERR_COUNT      0x068u
#define FEL_L2_DIR_PARITY_COUNT    0x06Cu
#define FEL_L2_EPOCH               0x070u

/* Reset values */
#define FEL_L2_ID_VALUE            0x464C3201u
#define FEL_L2_THRESHOLD_RESET     0x00000004u
#define FEL_L2_L1_PRESENT_RESET    0x00000200u
#define FEL_L2_STATUS_RESET        0x00000000u
#define FEL_L2_IRQ_STATUS_RESET    0x00000000u
#define FEL_L2_IRQ_ENABLE_RESET    0x00000000u
#define FEL_L2_COUNT_RESET         0x00000000u
#define FEL_L2_FLUSH_CTRL_RESET    0x00000000u
#define FEL_L2_FLUSH_ADDR_RESET    0x00000000u
#define FEL_L2_ECC_LOG_RESET       0x00000000u
#define FEL_L2_EPOCH_RESET         0x00000000u
#define FEL_L2_COUNT_MAX           0xFFFFFFFFu

/* SLICE */
#define FEL_L2_SLICE_ID_SHIFT      0u
#define FEL_L2_SLICE_ID_MASK       0x0000003Fu

/* THRESHOLD, legal values 1 to 4 */
#define FEL_L2_THRESHOLD_SHIFT     0u
#define FEL_L2_THRESHOLD_MASK      0x00000007u
#define FEL_L2_THRESHOLD_MIN       1u
#define FEL_L2_THRESHOLD_MAX       4u

/* L1_PRESENT, legal values 1 to 512 */
#define FEL_L2_L1_PRESENT_SHIFT    0u
#define FEL_L2_L1_PRESENT_MASK     0x000003FFu
#define FEL_L2_L1_PRESENT_MIN      1u
#define FEL_L2_L1_PRESENT_MAX      512u

/* STATUS */
#define FEL_L2_STATUS_READY_SHIFT       0u
#define FEL_L2_STATUS_READY_MASK        0x00000001u
#define FEL_L2_STATUS_FLUSH_BUSY_SHIFT  1u
#define FEL_L2_STATUS_FLUSH_BUSY_MASK   0x00000002u

/* IRQ_STATUS and IRQ_ENABLE */
#define FEL_L2_IRQ_PROTO_ERR_SHIFT   0u
#define FEL_L2_IRQ_PROTO_ERR_MASK    0x00000001u
#define FEL_L2_IRQ_ECC_CORR_SHIFT    1u
#define FEL_L2_IRQ_ECC_CORR_MASK     0x00000002u
#define FEL_L2_IRQ_ECC_UNCORR_SHIFT  2u
#define FEL_L2_IRQ_ECC_UNCORR_MASK   0x00000004u
#define FEL_L2_IRQ_AXI_RERR_SHIFT    3u
#define FEL_L2_IRQ_AXI_RERR_MASK     0x00000008u
#define FEL_L2_IRQ_AXI_BERR_SHIFT    4u
#define FEL_L2_IRQ_AXI_BERR_MASK     0x00000010u
#define FEL_L2_IRQ_FLUSH_DONE_SHIFT  5u
#define FEL_L2_IRQ_FLUSH_DONE_MASK   0x00000020u
#define FEL_L2_IRQ_DIR_PARITY_SHIFT  6u
#define FEL_L2_IRQ_DIR_PARITY_MASK   0x00000040u
#define FEL_L2_IRQ_ALL_MASK          0x0000007Fu

/* FLUSH_CTRL */
#define FEL_L2_FLUSH_CTRL_START_SHIFT  0u
#define FEL_L2_FLUSH_CTRL_START_MASK   0x00000001u
#define FEL_L2_FLUSH_CTRL_RANGE_SHIFT  1u
#define FEL_L2_FLUSH_CTRL_RANGE_MASK   0x00000002u

/* FLUSH_BASE and FLUSH_LIMIT hold a line address, addr[31:6] and addr[39:32] */
#define FEL_L2_FLUSH_LO_SHIFT      6u
#define FEL_L2_FLUSH_LO_MASK       0xFFFFFFC0u
#define FEL_L2_FLUSH_HI_SHIFT      0u
#define FEL_L2_FLUSH_HI_MASK       0x000000FFu

/* ECC log addresses, addr[31:3] and addr[39:32] */
#define FEL_L2_ECC_ADDR_LO_SHIFT   3u
#define FEL_L2_ECC_ADDR_LO_MASK    0xFFFFFFF8u
#define FEL_L2_ECC_ADDR_HI_SHIFT   0u
#define FEL_L2_ECC_ADDR_HI_MASK    0x000000FFu
#define FEL_L2_ECC_SYND_SHIFT      0u
#define FEL_L2_ECC_SYND_MASK       0x000000FFu

/* ECC_CLEAR */
#define FEL_L2_ECC_CLEAR_SHIFT     0u
#define FEL_L2_ECC_CLEAR_MASK      0x00000001u

/* EPOCH */
#define FEL_L2_EPOCH_SHIFT         0u
#define FEL_L2_EPOCH_MASK          0x000000FFu

#endif
