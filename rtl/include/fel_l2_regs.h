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
#define FEL_L2_DIR_PARITY_ADDR_LO  0x074u
#define FEL_L2_DIR_PARITY_ADDR_HI  0x078u
#define FEL_L2_ECC_UNCORR_OVERFLOW 0x07Cu
#define FEL_L2_ECC_SCRUB_DROP_COUNT 0x080u
#define FEL_L2_DMA_ERR_COUNT       0x084u
#define FEL_L2_DMA_ERR_ADDR_LO     0x088u
#define FEL_L2_DMA_ERR_ADDR_HI     0x08Cu
#define FEL_L2_DMA_ERR_CLEAR       0x090u
#define FEL_L2_CLASS_MAP(n)        (0x100u + 4u * (n))
#define FEL_L2_DMA_RD_CLASS        0x180u
#define FEL_L2_DMA_WR_CLASS        0x184u
#define FEL_L2_WAY_MASK(c)         (0x190u + 4u * (c))
#define FEL_L2_CLASS_MISS_COUNT(c) (0x1A0u + 4u * (c))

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
#define FEL_L2_DIR_PARITY_ADDR_RESET 0x00000000u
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
#define FEL_L2_IRQ_DMA_ERR_SHIFT     7u
#define FEL_L2_IRQ_DMA_ERR_MASK      0x00000080u
#define FEL_L2_IRQ_ALL_MASK          0x000000FFu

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

/* ECC log addresses: the byte address of the word, addr[31:3] and addr[39:32] */
#define FEL_L2_ECC_ADDR_LO_SHIFT   3u
#define FEL_L2_ECC_ADDR_LO_MASK    0xFFFFFFF8u
#define FEL_L2_ECC_ADDR_HI_SHIFT   0u
#define FEL_L2_ECC_ADDR_HI_MASK    0x000000FFu
#define FEL_L2_ECC_SYND_SHIFT      0u
#define FEL_L2_ECC_SYND_MASK       0x000000FFu

/* ECC_CLEAR, also clears ECC_UNCORR_OVERFLOW and ECC_SCRUB_DROP_COUNT */
#define FEL_L2_ECC_CLEAR_SHIFT     0u
#define FEL_L2_ECC_CLEAR_MASK      0x00000001u

/* DIR_PARITY_ADDR holds a line address, addr[31:6] and addr[39:32] */
#define FEL_L2_DIR_PARITY_ADDR_LO_SHIFT  6u
#define FEL_L2_DIR_PARITY_ADDR_LO_MASK   0xFFFFFFC0u
#define FEL_L2_DIR_PARITY_ADDR_HI_SHIFT  0u
#define FEL_L2_DIR_PARITY_ADDR_HI_MASK   0x000000FFu

/* ECC_UNCORR_OVERFLOW */
#define FEL_L2_ECC_UNCORR_OVERFLOW_SHIFT  0u
#define FEL_L2_ECC_UNCORR_OVERFLOW_MASK   0x00000001u

/* DMA_ERR_ADDR: the first refused burst, addr[31:0] in LO and the rest in HI */
#define FEL_L2_DMA_ERR_ADDR_HI_ADDR_SHIFT    0u
#define FEL_L2_DMA_ERR_ADDR_HI_ADDR_MASK     0x000000FFu
#define FEL_L2_DMA_ERR_ADDR_HI_WRITE_SHIFT   8u
#define FEL_L2_DMA_ERR_ADDR_HI_WRITE_MASK    0x00000100u
#define FEL_L2_DMA_ERR_ADDR_HI_SLVERR_SHIFT  9u
#define FEL_L2_DMA_ERR_ADDR_HI_SLVERR_MASK   0x00000200u
#define FEL_L2_DMA_ERR_ADDR_HI_ID_SHIFT      16u
#define FEL_L2_DMA_ERR_ADDR_HI_ID_MASK       0x000F0000u
#define FEL_L2_DMA_ERR_ADDR_HI_VALID_SHIFT   31u
#define FEL_L2_DMA_ERR_ADDR_HI_VALID_MASK    0x80000000u

/* DMA_ERR_CLEAR, clears DMA_ERR_COUNT and the capture */
#define FEL_L2_DMA_ERR_CLEAR_SHIFT  0u
#define FEL_L2_DMA_ERR_CLEAR_MASK   0x00000001u

/* Way partitioning: four classes, a 2-bit class per L1 (16 to a CLASS_MAP register) and per
   DMA ID, and a mask of the ways each class may fill. A WAY_MASK write with no way set is refused. */
#define FEL_L2_CLASS_COUNT          4u
#define FEL_L2_CLASS_MAP_COUNT      32u
#define FEL_L2_CLASS_PER_REG        16u
#define FEL_L2_CLASS_WIDTH          2u
#define FEL_L2_CLASS_MASK           0x3u
#define FEL_L2_CLASS_SHIFT(i)       (2u * ((i) % 16u))
#define FEL_L2_CLASS_MAP_OF_L1(l1)  FEL_L2_CLASS_MAP((l1) / 16u)
#define FEL_L2_WAY_MASK_MASK        0x0000FFFFu

/* EPOCH */
#define FEL_L2_EPOCH_SHIFT         0u
#define FEL_L2_EPOCH_MASK          0x000000FFu

#endif
