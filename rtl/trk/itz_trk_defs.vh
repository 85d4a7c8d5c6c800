// Tracking unit definitions

`ifndef ITZ_TRK_DEFS_VH
`define ITZ_TRK_DEFS_VH

// Context word fields (LSB, width)
`define ITZ_TRK_CTX_ACC_LSB        0
`define ITZ_TRK_CTX_ACC_W          280
`define ITZ_TRK_CTX_CARR_ACC_LSB   280
`define ITZ_TRK_CTX_CARR_FREQ_LSB  376
`define ITZ_TRK_CTX_CARR_RATE_LSB  440
`define ITZ_TRK_CTX_CARR_JERK_LSB  504
`define ITZ_TRK_CTX_CODE_PHASE_LSB 536
`define ITZ_TRK_CTX_CODE_FREQ_LSB  600
`define ITZ_TRK_CTX_CODE_RATE_LSB  664
`define ITZ_TRK_CTX_CODE_JERK_LSB  728
`define ITZ_TRK_CTX_CODE_CHIP_LSB  760
`define ITZ_TRK_CTX_SEC_LSB        772
`define ITZ_TRK_CTX_PERIOD_LSB     779
`define ITZ_TRK_CTX_INT_LEN_LSB    784
`define ITZ_TRK_CTX_SPACING_LSB    789
`define ITZ_TRK_CTX_SLOT_LSB       805
`define ITZ_TRK_CTX_MODE_LSB       811
`define ITZ_TRK_CTX_LEN_LSB        813
`define ITZ_TRK_CTX_LEN_VALID      826
`define ITZ_TRK_CTX_W              827

// Mailbox word fields (LSB)
`define ITZ_TRK_MB_MASK_LSB        0
`define ITZ_TRK_MB_MODE_LSB        12
`define ITZ_TRK_MB_SLOT_LSB        14
`define ITZ_TRK_MB_INT_LEN_LSB     20
`define ITZ_TRK_MB_SPACING_LSB     25
`define ITZ_TRK_MB_CARR_FREQ_LSB   41
`define ITZ_TRK_MB_CARR_RATE_LSB   105
`define ITZ_TRK_MB_CARR_JERK_LSB   137
`define ITZ_TRK_MB_CARR_PHASE_LSB  169
`define ITZ_TRK_MB_CODE_CHIP_LSB   201
`define ITZ_TRK_MB_CODE_FRAC_LSB   213
`define ITZ_TRK_MB_CODE_FREQ_LSB   245
`define ITZ_TRK_MB_CODE_RATE_LSB   309
`define ITZ_TRK_MB_CODE_JERK_LSB   341
`define ITZ_TRK_MB_SEC_LSB         373
`define ITZ_TRK_MB_W               380

// Dump record fields (LSB)
`define ITZ_TRK_DUMP_ACC_LSB       0
`define ITZ_TRK_DUMP_FRAC_LSB      280
`define ITZ_TRK_DUMP_SAMPLE_LSB    344
`define ITZ_TRK_DUMP_MODE_LSB      392
`define ITZ_TRK_DUMP_GEN_LSB       394
`define ITZ_TRK_DUMP_CH_LSB        398
`define ITZ_TRK_DUMP_BOC_LSB       404
`define ITZ_TRK_DUMP_EPOCH_LSB     405
`define ITZ_TRK_DUMP_W             406

// Latch word width
`define ITZ_TRK_LATCH_W            192

// Scheduler limits
`define ITZ_TRK_RING_BLOCKS        8
`define ITZ_TRK_MARGIN             64
`define ITZ_TRK_OUT_W              3

// Dump FIFO depth, set smaller from the command line for the layout with fewer lanes
`ifndef ITZ_TRK_DUMP_DEPTH_LOG2
`define ITZ_TRK_DUMP_DEPTH_LOG2    3
`endif

`endif
