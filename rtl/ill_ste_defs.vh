// Engine widths, fields and codes

`ifndef ILL_STE_DEFS_VH
`define ILL_STE_DEFS_VH

`include "ill_axi_defs.vh"

// Register bus widths
`define ILL_AXIL_ADDR_W 12
`define ILL_AXIL_DATA_W 32

// Samples and buffer words
`define ILL_SAMPLE_W 16
`define ILL_BEAT_SAMPLES 8
`define ILL_WORD_SAMPLES 16
`define ILL_WORD_W 256
`define ILL_WINDOW_SAMPLES 31
`define ILL_SEARCH_WORDS 1024
`define ILL_SEARCH_ADDR_W 10
`define ILL_SEARCH_BANKS 4
`define ILL_SEARCH_READ_WORDS 3
`define ILL_REF_WORDS 512
`define ILL_REF_ADDR_W 9
`define ILL_REF_BANKS 2
`define ILL_REF_READ_WORDS 2
`define ILL_PITCH_W 11
`define ILL_TILEBUF_RD_LAT 2
`define ILL_TILE_MAX_KERNELS 32

// Frame and job field widths
`define ILL_LINES_W 10
`define ILL_SAMPLES_W 14
`define ILL_STRIDE_W 24
`define ILL_GRID_N_W 9
`define ILL_KERNEL_IDX_W 14
`define ILL_GRID_STEP_Z_W 14
`define ILL_GRID_STEP_X_W 9
`define ILL_KA_W 9
`define ILL_KL_W 4
`define ILL_SA_W 7
`define ILL_SL_W 4
`define ILL_DLOG_W 2
`define ILL_LEVEL_W 2
`define ILL_STRAIN_WIN_W 5
`define ILL_TAG_W 16
`define ILL_MEAN_W 9
`define ILL_MEAN_LOG_W 4
`define ILL_MEAN_HEAD_W 8
`define ILL_QUEUE_DEPTH 8
`define ILL_QUEUE_COUNT_W 4

// Job limits
`define ILL_MAX_LINES 512
`define ILL_MAX_SAMPLES 8192
`define ILL_MIN_SAMPLES 8
`define ILL_MAX_GRID_N 256
`define ILL_MAX_KERNELS 8192
`define ILL_MIN_KA 8
`define ILL_MAX_KA 256
`define ILL_MIN_KL 1
`define ILL_MAX_KL 15
`define ILL_MAX_SA 64
`define ILL_MAX_SL 8
`define ILL_MIN_STRAIN_WIN 3
`define ILL_MAX_STRAIN_WIN 31
`define ILL_MAX_LEVELS_RF 3
`define ILL_MAX_LEVELS_BMODE 2

// Lags, centres and displacements (signed)
`define ILL_LAG_A_W 8
`define ILL_LAG_L_W 5
`define ILL_CENTRE_A_W 12
`define ILL_CENTRE_L_W 6
`define ILL_FRAC_W 8
`define ILL_DISP_A_W 20
`define ILL_DISP_L_W 14
`define ILL_FIELD_W 34

// Arithmetic
`define ILL_ACC_W 48
`define ILL_NCC_W 16
`define ILL_STRAIN_W 11
`define ILL_ARRAY_LANES 16
`define ILL_PEAK_LAGS_PER_CYCLE 4

// Half-band decimator
`define ILL_HB_TAPS 11
`define ILL_HB_SHIFT 9

// Reciprocal square root
`define ILL_RSQRT_M_W 24
`define ILL_RSQRT_Y_W 24
`define ILL_RSQRT_Y_FRAC 22
`define ILL_RSQRT_INDEX_W 6
`define ILL_RSQRT_STEPS 2

// Register offsets
`define ILL_REG_ID 12'h000
`define ILL_REG_BUILD 12'h004
`define ILL_REG_CTRL 12'h008
`define ILL_REG_SUBMIT 12'h00C
`define ILL_REG_STATUS 12'h010
`define ILL_REG_IRQ_STATUS 12'h014
`define ILL_REG_IRQ_ENABLE 12'h018
`define ILL_REG_COMPLETION 12'h01C
`define ILL_REG_DONE_COUNT 12'h020
`define ILL_REG_ERR_ADDR_LO 12'h024
`define ILL_REG_ERR_ADDR_HI 12'h028
`define ILL_REG_VERSION 12'h02C
`define ILL_REG_JOB_CYCLES 12'h030
`define ILL_REG_BUSY_CYCLES 12'h034
`define ILL_REG_LEVEL0_CYCLES 12'h038
`define ILL_REG_LEVEL1_CYCLES 12'h03C
`define ILL_REG_LEVEL2_CYCLES 12'h040
`define ILL_REG_FRAME_A_LO 12'h100
`define ILL_REG_FRAME_A_HI 12'h104
`define ILL_REG_FRAME_B_LO 12'h108
`define ILL_REG_FRAME_B_HI 12'h10C
`define ILL_REG_STRIDE 12'h110
`define ILL_REG_FRAME_SIZE 12'h114
`define ILL_REG_GRID_FIRST 12'h118
`define ILL_REG_GRID_STEP 12'h11C
`define ILL_REG_GRID_COUNT 12'h120
`define ILL_REG_JOB_MODE 12'h124
`define ILL_REG_STRAIN 12'h128
`define ILL_REG_BMODE_MEAN 12'h12C
`define ILL_REG_RESULT_LO 12'h130
`define ILL_REG_RESULT_HI 12'h134
`define ILL_REG_TAG 12'h138
`define ILL_REG_LEVEL_KERNEL0 12'h140
`define ILL_REG_LEVEL_SEARCH0 12'h144
`define ILL_REG_LEVEL_KERNEL1 12'h150
`define ILL_REG_LEVEL_SEARCH1 12'h154
`define ILL_REG_LEVEL_KERNEL2 12'h160
`define ILL_REG_LEVEL_SEARCH2 12'h164

`define ILL_ID_VALUE 32'h5354_4531
`define ILL_VERSION_VALUE 32'h0000_0100

// Register fields
`define ILL_CTRL_RESUME 0
`define ILL_CTRL_FLUSH 1
`define ILL_STATUS_BUSY 0
`define ILL_STATUS_HALTED 1
`define ILL_STATUS_CHECKING 2
`define ILL_STATUS_QUEUE 7:4
`define ILL_STATUS_ENTRY 11:8
`define ILL_IRQ_DONE 0
`define ILL_IRQ_ABORT 1
`define ILL_IRQ_REJECT 2
`define ILL_IRQ_IDLE 3
`define ILL_IRQ_W 4
`define ILL_COMP_TAG 15:0
`define ILL_COMP_OUTCOME 17:16
`define ILL_COMP_ERR_RESP 19:18
`define ILL_COMP_ERR_WRITE 20
`define ILL_FRAME_SAMPLES 13:0
`define ILL_FRAME_LINES 25:16
`define ILL_GRID_Z 13:0
`define ILL_GRID_X 24:16
`define ILL_GRID_NZ 8:0
`define ILL_GRID_NX 24:16
`define ILL_MODE_LEVELS 1:0
`define ILL_MODE_FORMAT 8
`define ILL_STRAIN_WIN 4:0
`define ILL_STRAIN_THRESHOLD 31:16
`define ILL_MEAN_WINDOW 8:0
`define ILL_LEVEL_KA 8:0
`define ILL_LEVEL_KL 19:16
`define ILL_LEVEL_DLOG 25:24
`define ILL_LEVEL_SA 6:0
`define ILL_LEVEL_SL 19:16

// Completion outcomes
`define ILL_OUTCOME_NONE 2'd0
`define ILL_OUTCOME_DONE 2'd1
`define ILL_OUTCOME_ABORTED 2'd2

// Sample formats
`define ILL_FORMAT_RF 1'b0
`define ILL_FORMAT_BMODE 1'b1

// Entry codes, lowest failing rule reported
`define ILL_ENTRY_W 4
`define ILL_ENTRY_OK 4'd0
`define ILL_ENTRY_QUEUE_FULL 4'd1
`define ILL_ENTRY_FORMAT 4'd2
`define ILL_ENTRY_FRAME_SIZE 4'd3
`define ILL_ENTRY_ALIGN 4'd4
`define ILL_ENTRY_STRIDE 4'd5
`define ILL_ENTRY_ADDRESS 4'd6
`define ILL_ENTRY_GRID_COUNT 4'd7
`define ILL_ENTRY_GRID_RANGE 4'd8
`define ILL_ENTRY_LEVEL_COUNT 4'd9
`define ILL_ENTRY_KERNEL 4'd10
`define ILL_ENTRY_SEARCH 4'd11
`define ILL_ENTRY_STRAIN 4'd12
`define ILL_ENTRY_MEAN_WINDOW 4'd13

// Record layout
`define ILL_REC_W 64
`define ILL_REC_DISP_A 63:44
`define ILL_REC_DISP_L 43:30
`define ILL_REC_NCC 29:14
`define ILL_REC_STRAIN 13:3
`define ILL_REC_FLAG_ZERO 2
`define ILL_REC_FLAG_EDGE 1
`define ILL_REC_FLAG_MASKED 0

// Level parameters within a job word
`define ILL_LVL_W 32
`define ILL_LVL_KA 8:0
`define ILL_LVL_KL 12:9
`define ILL_LVL_DLOG 14:13
`define ILL_LVL_SA 21:15
`define ILL_LVL_SL 25:22

// Queued job word
`define ILL_JOB_FRAME_A 39:0
`define ILL_JOB_FRAME_B 79:40
`define ILL_JOB_RESULT 119:80
`define ILL_JOB_STRIDE 143:120
`define ILL_JOB_SAMPLES 157:144
`define ILL_JOB_LINES 167:158
`define ILL_JOB_GRID_Z 181:168
`define ILL_JOB_GRID_X 190:182
`define ILL_JOB_STEP_Z 204:191
`define ILL_JOB_STEP_X 213:205
`define ILL_JOB_NZ 222:214
`define ILL_JOB_NX 231:223
`define ILL_JOB_LEVELS 233:232
`define ILL_JOB_STRAIN_WIN 238:234
`define ILL_JOB_THRESHOLD 254:239
`define ILL_JOB_MEAN 263:255
`define ILL_JOB_TAG 279:264
`define ILL_JOB_LEVEL0 311:280
`define ILL_JOB_LEVEL1 343:312
`define ILL_JOB_LEVEL2 375:344
`define ILL_JOB_W 376

// Fill descriptor, sequencer to pyramid filter
`define ILL_FILL_SEARCH 0
`define ILL_FILL_HALF 1
`define ILL_FILL_DLOG 3:2
`define ILL_FILL_LINES 13:4
`define ILL_FILL_PITCH 24:14
`define ILL_FILL_ZEROS_BEFORE 34:25
`define ILL_FILL_MEM_SAMPLES 48:35
`define ILL_FILL_ZEROS_AFTER 58:49
`define ILL_FILL_MEAN_LOG 62:59
`define ILL_FILL_MEAN_HEAD 70:63
`define ILL_FILL_MEAN_FETCH 84:71
`define ILL_FILL_W 85

// Kernel descriptor, sequencer to correlation array
`define ILL_KD_INDEX 13:0
`define ILL_KD_HALF 14
`define ILL_KD_REF_WORD 23:15
`define ILL_KD_REF_OFFSET 27:24
`define ILL_KD_REF_PITCH 38:28
`define ILL_KD_KA 47:39
`define ILL_KD_KL 51:48
`define ILL_KD_SEARCH_WORD 61:52
`define ILL_KD_SEARCH_OFFSET 65:62
`define ILL_KD_SEARCH_PITCH 76:66
`define ILL_KD_A_LO 84:77
`define ILL_KD_A_HI 92:85
`define ILL_KD_L_LO 97:93
`define ILL_KD_L_HI 102:98
`define ILL_KD_CENTRE_A 114:103
`define ILL_KD_CENTRE_L 120:115
`define ILL_KD_EMPTY 121
`define ILL_KD_TILE_LAST 122
`define ILL_KD_W 123

// Kernel sideband carried with every group, correlation array to peak unit
`define ILL_KS_INDEX 13:0
`define ILL_KS_A_LO 21:14
`define ILL_KS_A_HI 29:22
`define ILL_KS_L_LO 34:30
`define ILL_KS_L_HI 39:35
`define ILL_KS_CENTRE_A 51:40
`define ILL_KS_CENTRE_L 57:52
`define ILL_KS_EMPTY 58
`define ILL_KS_W 59

// Group header, correlation array to peak unit
`define ILL_GH_LAG_A 7:0
`define ILL_GH_LAG_L 12:8
`define ILL_GH_MASK 28:13
`define ILL_GH_FIRST 29
`define ILL_GH_LAST 30
`define ILL_GH_ROW_LAST 31
`define ILL_GH_W 32

// Peak result, peak unit to sub-sample interpolator
`define ILL_PK_INDEX 13:0
`define ILL_PK_CENTRE_A 25:14
`define ILL_PK_CENTRE_L 31:26
`define ILL_PK_LAG_A 39:32
`define ILL_PK_LAG_L 44:40
`define ILL_PK_NCC 60:45
`define ILL_PK_AX_MINUS 76:61
`define ILL_PK_AX_PLUS 92:77
`define ILL_PK_LAT_MINUS 108:93
`define ILL_PK_LAT_PLUS 124:109
`define ILL_PK_FIT_AX 125
`define ILL_PK_FIT_LAT 126
`define ILL_PK_ZERO 127
`define ILL_PK_EDGE 128
`define ILL_PK_W 129

// Kernel result, sub-sample interpolator onward (level units)
`define ILL_KR_INDEX 13:0
`define ILL_KR_DISP_A 33:14
`define ILL_KR_DISP_L 47:34
`define ILL_KR_NCC 63:48
`define ILL_KR_ZERO 64
`define ILL_KR_EDGE 65
`define ILL_KR_W 66

// Field RAM entry
`define ILL_FIELD_DISP_A 19:0
`define ILL_FIELD_DISP_L 33:20
`define ILL_FIELD_DEPTH 8192
`define ILL_FIELD_MACRO_W 39

// Strain and record configuration, sequencer to strain estimator
`define ILL_SC_NZ 8:0
`define ILL_SC_NX 17:9
`define ILL_SC_STEP_Z 31:18
`define ILL_SC_DLOG 33:32
`define ILL_SC_WIN 38:34
`define ILL_SC_THRESHOLD 54:39
`define ILL_SC_W 55

// Write descriptor, sequencer to DMA
`define ILL_WRD_ADDR 39:0
`define ILL_WRD_RECORDS 53:40
`define ILL_WRD_W 54

// DMA error report
`define ILL_ERR_ADDR 39:0
`define ILL_ERR_RESP 41:40
`define ILL_ERR_WRITE 42
`define ILL_ERR_W 43

`endif
