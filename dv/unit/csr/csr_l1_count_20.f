+define+FEL_L1_COUNT=20
-f dv/unit/csr/csr.f
