+define+FEL_L1_COUNT=3
+define+FEL_SETS=2
+define+FEL_WAYS=2
+define+FEL_MSHR_N=2
+define+FEL_WB_N=2
+define+FEL_PWL_N=2
+define+FEL_CTAB_N=2
+define+FEL_RSV_N=2
+define+FEL_WAIT_N=4
+define+FEL_MSHR_TARGETS=2
+define+FEL_RSP_SLOTS=2
+define+FEL_TID_W=2
+define+FEL_RSV_TIMEOUT=16
+define+FEL_DMA_WAIT_MAX=1
+define+FEL_DMA_RD_WAIT_MAX=1
+define+FEL_DMA_WR_WAIT_MAX=1
+define+FEL_DMA_RBUF_N=2
+define+FEL_DMA_WBUF_N=2
