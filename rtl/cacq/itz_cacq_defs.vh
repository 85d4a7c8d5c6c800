// Coarse search local definitions

`ifndef ITZ_CACQ_DEFS_VH
`define ITZ_CACQ_DEFS_VH

// Job kinds on the FFT port
`define ITZ_CACQ_JOB_CODE 2'd0
`define ITZ_CACQ_JOB_SIGNAL 2'd1
`define ITZ_CACQ_JOB_CORR 2'd2

// Job descriptor fields
`define ITZ_CACQ_DESC_W 18
`define ITZ_CACQ_DESC_KIND 1:0
`define ITZ_CACQ_DESC_SLOT 8:2
`define ITZ_CACQ_DESC_HYP 15:9
`define ITZ_CACQ_DESC_FIRST 16
`define ITZ_CACQ_DESC_LAST 17

// Staging entry fields
`define ITZ_CACQ_STAGE_W 87
`define ITZ_CACQ_STAGE_DET 0
`define ITZ_CACQ_STAGE_PEAK 32:1
`define ITZ_CACQ_STAGE_OFFS 46:33
`define ITZ_CACQ_STAGE_SEC 78:47
`define ITZ_CACQ_STAGE_EXP 86:79

// Bin, spectrum row and accumulator row widths of the largest transform
`define ITZ_CACQ_BIN_W `ITZ_FFT_LOG2N_MAX
`define ITZ_CACQ_QUARTER_W (`ITZ_FFT_LOG2N_MAX - 2)
`define ITZ_CACQ_ROW_W (`ITZ_FFT_LOG2N_MAX - 3)

// Accumulator planes, one per hypothesis of the largest group
`define ITZ_CACQ_MIN_LOG2N 6
`define ITZ_CACQ_MIN_N_PLANES (1 << (`ITZ_FFT_LOG2N_MAX - `ITZ_CACQ_MIN_LOG2N))
`define ITZ_CACQ_PLANES \
  ((`ITZ_CACQ_MIN_N_PLANES < `ITZ_MAX_HYP) ? `ITZ_CACQ_MIN_N_PLANES : `ITZ_MAX_HYP)

// Feeder pipeline allowance in the input FIFO
`define ITZ_CACQ_IN_DEPTH_LOG2 4
`define ITZ_CACQ_IN_SLACK 8

`endif
