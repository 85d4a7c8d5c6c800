// Loop engine definitions

`ifndef ITZ_LOOP_DEFS_VH
`define ITZ_LOOP_DEFS_VH

// Loop state word fields (LSB)
`define ITZ_LOOP_ST_ACC2        0
`define ITZ_LOOP_ST_ACC3        64
`define ITZ_LOOP_ST_PREV_I      128
`define ITZ_LOOP_ST_PREV_Q      156
`define ITZ_LOOP_ST_PREV_PHASE  184
`define ITZ_LOOP_ST_PREV_SAMPLE 216
`define ITZ_LOOP_ST_LOCK_FILT   264
`define ITZ_LOOP_ST_CN0_COUNT   280
`define ITZ_LOOP_ST_CN0_SUM2    289
`define ITZ_LOOP_ST_CN0_SUM4    329
`define ITZ_LOOP_ST_FINE_FREQ   393
`define ITZ_LOOP_ST_PERIOD      457
`define ITZ_LOOP_ST_INT_CUR     462
`define ITZ_LOOP_ST_INT_NEXT    467
`define ITZ_LOOP_ST_HAVE_PREV   472
`define ITZ_LOOP_ST_PREV_OK     473
`define ITZ_LOOP_ST_GEN         474
`define ITZ_LOOP_ST_GEN_VALID   478
`define ITZ_LOOP_ST_GEN_PREV    479
`define ITZ_LOOP_ST_TRANS       483
`define ITZ_LOOP_ST_MODE        484
`define ITZ_LOOP_ST_MODE_PREV   486
`define ITZ_LOOP_ST_LOOP_SET    488
`define ITZ_LOOP_ST_START       490
`define ITZ_LOOP_ST_BITSYNC_DUE 538
`define ITZ_LOOP_ST_BIT_EDGE    539
`define ITZ_LOOP_ST_PLL_LOCK    544
`define ITZ_LOOP_ST_CODE_LOCK   545
`define ITZ_LOOP_ST_CN0         546
`define ITZ_LOOP_ST_RATE        554
`define ITZ_LOOP_ST_JERK        586
`define ITZ_LOOP_ST_FIRST       618
`define ITZ_LOOP_ST_SLOT        666
`define ITZ_LOOP_ST_PREV_FRAC   672
`define ITZ_LOOP_ST_CODE_FREQ   736
`define ITZ_LOOP_ST_ACC4        800
`define ITZ_LOOP_ST_BUMP_EARLY  864
`define ITZ_LOOP_ST_BUMP_LATE   868
`define ITZ_LOOP_ST_CN0_SHIFT   872
`define ITZ_LOOP_ST_W           878

// Pending commit word fields (LSB)
`define ITZ_LOOP_CM_MASK        0
`define ITZ_LOOP_CM_MODE        12
`define ITZ_LOOP_CM_SLOT        14
`define ITZ_LOOP_CM_INT_LEN     20
`define ITZ_LOOP_CM_SPACING     25
`define ITZ_LOOP_CM_LOOP_SET    41
`define ITZ_LOOP_CM_CARR_FREQ   43
`define ITZ_LOOP_CM_CARR_RATE   107
`define ITZ_LOOP_CM_CARR_JERK   139
`define ITZ_LOOP_CM_CARR_PHASE  171
`define ITZ_LOOP_CM_CODE_CHIP   203
`define ITZ_LOOP_CM_CODE_FRAC   215
`define ITZ_LOOP_CM_CODE_FREQ   247
`define ITZ_LOOP_CM_SEC         311
`define ITZ_LOOP_CM_W           318

// Pending handover word fields (LSB)
`define ITZ_LOOP_HO_REF         0
`define ITZ_LOOP_HO_FREQ        48
`define ITZ_LOOP_HO_RATE        112
`define ITZ_LOOP_HO_PHASE       144
`define ITZ_LOOP_HO_CODE        176
`define ITZ_LOOP_HO_EDGE        208
`define ITZ_LOOP_HO_W           213

// Commit states per channel
`define ITZ_LOOP_CS_IDLE        2'd0
`define ITZ_LOOP_CS_PEND        2'd1
`define ITZ_LOOP_CS_SENT        2'd2

// Sequencer states
`define ITZ_LOOP_S_IDLE       6'd0
`define ITZ_LOOP_S_READ       6'd1
`define ITZ_LOOP_S_LOAD       6'd2
`define ITZ_LOOP_S_CLASS      6'd3
`define ITZ_LOOP_S_T_SCALE    6'd4
`define ITZ_LOOP_S_T_MUL      6'd5
`define ITZ_LOOP_S_T_SUMS     6'd6
`define ITZ_LOOP_S_T_FLL      6'd7
`define ITZ_LOOP_S_T_DLL      6'd8
`define ITZ_LOOP_S_T_LOCK     6'd9
`define ITZ_LOOP_S_T_COEF     6'd10
`define ITZ_LOOP_S_T_ACC3A    6'd11
`define ITZ_LOOP_S_T_ACC3B    6'd12
`define ITZ_LOOP_S_T_RATE     6'd13
`define ITZ_LOOP_S_T_ACC2A    6'd14
`define ITZ_LOOP_S_T_ACC2B    6'd15
`define ITZ_LOOP_S_T_ACC2C    6'd16
`define ITZ_LOOP_S_T_JERK     6'd17
`define ITZ_LOOP_S_T_CN0A     6'd18
`define ITZ_LOOP_S_T_CN0B     6'd19
`define ITZ_LOOP_S_T_CN0C     6'd20
`define ITZ_LOOP_S_T_OUT      6'd21
`define ITZ_LOOP_S_H_MUL0     6'd22
`define ITZ_LOOP_S_H_MUL1     6'd23
`define ITZ_LOOP_S_H_MUL2     6'd24
`define ITZ_LOOP_S_H_SET      6'd25
`define ITZ_LOOP_S_MERGE      6'd26
`define ITZ_LOOP_S_CODE_MUL   6'd27
`define ITZ_LOOP_S_CODE_SUM   6'd28
`define ITZ_LOOP_S_CODE_OUT   6'd29
`define ITZ_LOOP_S_START      6'd30
`define ITZ_LOOP_S_START_SET  6'd31
`define ITZ_LOOP_S_CMD        6'd32
`define ITZ_LOOP_S_WRITE      6'd33
`define ITZ_LOOP_S_WAIT       6'd34
`define ITZ_LOOP_S_H_EDGE     6'd35
`define ITZ_LOOP_S_T_CN0P     6'd36
`define ITZ_LOOP_S_T_CN0S     6'd37
`define ITZ_LOOP_S_T_CN0L     6'd38

// Engine jobs
`define ITZ_LOOP_JOB_DUMP       2'd0
`define ITZ_LOOP_JOB_START      2'd1
`define ITZ_LOOP_JOB_FINE       2'd2
`define ITZ_LOOP_JOB_STOP       2'd3

// Code rate aiding, round(2^40 / 1540)
`define ITZ_LOOP_K1540          32'd713968589

// Spacing of a fine start, 1 chip early-late and 2 chips outer, 2^-6 chip
`define ITZ_LOOP_FINE_SPACING   16'h8040

`endif
