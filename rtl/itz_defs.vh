// Itzehoe-GNSS shared definitions

`ifndef ITZ_DEFS_VH
`define ITZ_DEFS_VH

// Block version
`define ITZ_VERSION_MAJOR   8'd1
`define ITZ_VERSION_MINOR   8'd0

// Block sizes
// The layout of the large units sets smaller channel and lane counts from the
// command line, so each of these can be defined ahead of this file.
`ifndef ITZ_NUM_CH
`define ITZ_NUM_CH          48
`endif
`ifndef ITZ_CH_W
`define ITZ_CH_W            6
`endif
`ifndef ITZ_NUM_LANES
`define ITZ_NUM_LANES       8
`endif
`ifndef ITZ_LANE_W
`define ITZ_LANE_W          3
`endif
`define ITZ_SIDX_W          48
`define ITZ_BLOCK_LOG2      9
`define ITZ_RING_LOG2       12
`define ITZ_RING_WORDS_LOG2 9
`define ITZ_GEN_W           4
`define ITZ_NUM_SLOTS       64
`define ITZ_SLOT_W          6
`define ITZ_CHIP_W          12
`define ITZ_MAX_CHIPS       4092
`define ITZ_SEC_MAX         100
`define ITZ_SEC_W           7
`define ITZ_WINDOW_CHIPS    128

// Front-end sample formats
`define ITZ_SMP_W           4
`define ITZ_RING_WORD_W     64
`define ITZ_SNAP_WORDS_LOG2 13

// Input width modes
`define ITZ_FE_BITS_2       2'd0
`define ITZ_FE_BITS_3       2'd1
`define ITZ_FE_BITS_4       2'd2

// AGC histograms
`define ITZ_AGC_COUNT_W     21
`define ITZ_AGC_LEVELS      8
`define ITZ_AGC_BUS_W       168
`define ITZ_AGC_WINDOW_MIN  8
`define ITZ_AGC_WINDOW_MAX  20
`define ITZ_AGC_WINDOW_RST  16

// NCO widths
`define ITZ_PHASE_W         32
`define ITZ_FREQ_W          64
`define ITZ_RATE_W          32
`define ITZ_JERK_W          32
`define ITZ_CYCLE_W         32

// Correlator
`define ITZ_NUM_TAPS        5
`define ITZ_ACC_W           28
`define ITZ_SPACING_W       8

// Channel modes
`define ITZ_MODE_IDLE       2'd0
`define ITZ_MODE_FINE       2'd1
`define ITZ_MODE_TRACK      2'd2
`define ITZ_MODE_HOLD       2'd3

// Channel command kinds (commit and lane command)
`define ITZ_CMD_START       2'd1
`define ITZ_CMD_UPDATE      2'd2
`define ITZ_CMD_STOP        2'd3

// Channel field mask bits
`define ITZ_FLD_MODE        0
`define ITZ_FLD_SLOT        1
`define ITZ_FLD_INT_LEN     2
`define ITZ_FLD_SPACING     3
`define ITZ_FLD_CARR_FREQ   4
`define ITZ_FLD_CARR_RATE   5
`define ITZ_FLD_CARR_JERK   6
`define ITZ_FLD_CODE_PHASE  7
`define ITZ_FLD_CARR_PHASE  8
`define ITZ_FLD_LOOP_SET    9
`define ITZ_FLD_SEC_INDEX   10
`define ITZ_FLD_CODE_FREQ   11
`define ITZ_FLD_W           12

// Channel owner states
`define ITZ_OWN_FREE        2'd0
`define ITZ_OWN_FINE        2'd1
`define ITZ_OWN_HOST        2'd2

// Channel stop reasons
`define ITZ_STOP_HOST       2'd0
`define ITZ_STOP_OVERRUN    2'd1
`define ITZ_STOP_FINE       2'd2

// FFT engine
// The layout of the FFT and coarse search units sets a smaller largest
// transform from the command line. It must be even, because the banks are
// addressed by base-4 digits.
`ifndef ITZ_FFT_LOG2N_MAX
`define ITZ_FFT_LOG2N_MAX   14
`endif
`define ITZ_FFT_DATA_W      18
`define ITZ_FFT_CPLX_W      36
`define ITZ_FFT_BEAT_W      144
`define ITZ_FFT_IDX_W       14
`define ITZ_FFT_LOG2N_W     4
`define ITZ_FFT_BATCH_W     9
`define ITZ_FFT_EXP_W       5

// Coarse search
`define ITZ_MAX_HYP         128
`define ITZ_HYP_W           7
`define ITZ_NUM_MASKS       4
`define ITZ_CAND_DEPTH_LOG2 4
`define ITZ_CAND_W          384
`define ITZ_SEARCH_ID_W     16

// Fine acquisition
`ifndef ITZ_FA_SLOTS
`define ITZ_FA_SLOTS        8
`endif
`define ITZ_FA_SLOT_W       ((`ITZ_FA_SLOTS > 2) ? $clog2(`ITZ_FA_SLOTS) : 1)
`define ITZ_FA_DEPTH        540
`define ITZ_HO_DEPTH_LOG2   3

// Records
`define ITZ_REC_W           256
`define ITZ_REC_BEATS       4

// Record types
`define ITZ_REC_EPOCH       8'h01
`define ITZ_REC_CHAN_MEAS   8'h02
`define ITZ_REC_TIME_MARK   8'h03
`define ITZ_REC_NAV         8'h04
`define ITZ_REC_HANDOVER    8'h05

// Handover status codes
`define ITZ_HO_PASS         3'd0
`define ITZ_HO_FAIL         3'd1
`define ITZ_HO_LATE         3'd2
`define ITZ_HO_ABORTED      3'd3
`define ITZ_HO_COARSE       3'd4
`define ITZ_HO_UNSUPPORTED  3'd5

// Interrupt sources
`define ITZ_IRQ_EPOCH       0
`define ITZ_IRQ_TIME_MARK   1
`define ITZ_IRQ_TICK_DROP   2
`define ITZ_IRQ_SNAP_DONE   3
`define ITZ_IRQ_SNAP_REFUSE 4
`define ITZ_IRQ_SEARCH_DONE 5
`define ITZ_IRQ_HANDOVER    6
`define ITZ_IRQ_OVERRUN     7
`define ITZ_IRQ_COMMIT      8
`define ITZ_IRQ_DMA_MEAS    9
`define ITZ_IRQ_DMA_NAV     10
`define ITZ_IRQ_DMA_ACQ     11
`define ITZ_IRQ_MEAS_DROP   12
`define ITZ_IRQ_NAV_DROP    13
`define ITZ_IRQ_FE_ERROR    14
`define ITZ_IRQ_FINE_ERROR  15
`define ITZ_IRQ_AGC_WINDOW  16
`define ITZ_IRQ_SYNC_LOST   17
`define ITZ_IRQ_W           18

`endif
