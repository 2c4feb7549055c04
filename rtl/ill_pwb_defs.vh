// Beamformer widths, fields and codes

`ifndef ILL_PWB_DEFS_VH
`define ILL_PWB_DEFS_VH

`include "ill_axi_defs.vh"

// Register slave
`define ILL_PWB_AXIL_ADDR_W 12
`define ILL_PWB_AXIL_DATA_W 32

// Array and image limits
`define ILL_PWB_CHANNELS 128
`define ILL_PWB_GENERATORS 129
`define ILL_PWB_LANES 2
`define ILL_PWB_MAX_ANGLES 16
`define ILL_PWB_MIN_SAMPLES 64
`define ILL_PWB_MAX_SAMPLES 8192
`define ILL_PWB_MIN_PITCH16 16
`define ILL_PWB_MAX_PITCH16 64
`define ILL_PWB_MAX_COLUMNS 256
`define ILL_PWB_MAX_ROWS 4096
`define ILL_PWB_ROW_LIMIT 8192
`define ILL_PWB_MIN_FNUM16 8
`define ILL_PWB_MAX_FNUM16 64
`define ILL_PWB_MIN_AMIN 1
`define ILL_PWB_MAX_AMIN 64
`define ILL_PWB_APOD_ENTRIES 32
`define ILL_PWB_QUEUE_DEPTH 8
`define ILL_PWB_COMP_DEPTH 8

// Field widths
`define ILL_PWB_ANGLE_W 4
`define ILL_PWB_ANGLES_W 5
`define ILL_PWB_SAMPLES_W 14
`define ILL_PWB_PITCH_W 7
`define ILL_PWB_XPOS_W 14
`define ILL_PWB_COLUMN_W 8
`define ILL_PWB_COLUMNS_W 9
`define ILL_PWB_PASS_W 7
`define ILL_PWB_ROW_W 13
`define ILL_PWB_ROWS_W 13
`define ILL_PWB_T0_W 20
`define ILL_PWB_FNUM_W 7
`define ILL_PWB_AMIN_W 7
`define ILL_PWB_AMIN16_W 13
`define ILL_PWB_APERTURE_W 16
`define ILL_PWB_SLOPE_W 14
`define ILL_PWB_SHIFT_W 4
`define ILL_PWB_ROUND_W 3
`define ILL_PWB_TAG_W 32
`define ILL_PWB_LSTRIDE_W 24
`define ILL_PWB_ASTRIDE_W 32
`define ILL_PWB_WEIGHT_W 8
`define ILL_PWB_APOD_W 256

// Transmit term: T/64 with 16 fractional bits
`define ILL_PWB_TX_FRAC 16
`define ILL_PWB_TX_W 42
`define ILL_PWB_ORIGIN_FRAC 8
`define ILL_PWB_ROW_A_W 32
`define ILL_PWB_COL_A_W 32
`define ILL_PWB_ROW_A_MAX 32'h0020_0000

// Receive term: T/16, exact integer square root
`define ILL_PWB_OFFSET_W 15
`define ILL_PWB_RADICAND_W 34
`define ILL_PWB_RX_W 17
`define ILL_PWB_RX64_W 19
`define ILL_PWB_RESIDUAL_W 19
`define ILL_PWB_RX_MAX_STEP 8

// Sample position: T/64, 6-bit fraction
`define ILL_PWB_POS_W 28
`define ILL_PWB_FRAC_W 6
`define ILL_PWB_KIDX_W 22
`define ILL_PWB_APOD_INDEX_W 6

// Arithmetic
`define ILL_PWB_SAMPLE_W 16
`define ILL_PWB_PRODUCT_W 24
`define ILL_PWB_LANE_SUM_W 31
`define ILL_PWB_ACC_W 24
`define ILL_PWB_OUT_W 16
`define ILL_PWB_ANGLE_SHIFT_BASE 7

// Channel buffer: two halves of 16 banks, 8 channels of 32 words per bank
`define ILL_PWB_WORD_SAMPLES 16
`define ILL_PWB_WORD_W 256
`define ILL_PWB_HALF_SAMPLES 512
`define ILL_PWB_CHAN_WORDS 32
`define ILL_PWB_WORD_IDX_W 5
`define ILL_PWB_BANKS 16
`define ILL_PWB_BANK_DEPTH 256
`define ILL_PWB_BANK_ADDR_W 8
`define ILL_PWB_CHANNEL_W 7

// Band accumulator: one bank per lane, 4 rows a word
`define ILL_PWB_ACC_ROWS 4
`define ILL_PWB_ACC_WORD_W 96
`define ILL_PWB_ACC_DEPTH 8192
`define ILL_PWB_ACC_ADDR_W 13

// Register offsets
`define ILL_PWB_REG_ID 12'h000
`define ILL_PWB_REG_VERSION 12'h004
`define ILL_PWB_REG_CTRL 12'h008
`define ILL_PWB_REG_SUBMIT_LO 12'h00C
`define ILL_PWB_REG_SUBMIT_HI 12'h010
`define ILL_PWB_REG_STATUS 12'h014
`define ILL_PWB_REG_IRQ_STATUS 12'h018
`define ILL_PWB_REG_IRQ_ENABLE 12'h01C
`define ILL_PWB_REG_COMP_TAG 12'h020
`define ILL_PWB_REG_COMP_STATUS 12'h024
`define ILL_PWB_REG_COMP_SATURATED 12'h028
`define ILL_PWB_REG_COMP_CYCLES 12'h02C
`define ILL_PWB_REG_COMP_BUSY 12'h030
`define ILL_PWB_REG_DONE_COUNT 12'h034
`define ILL_PWB_REG_ERR_ADDR_LO 12'h038
`define ILL_PWB_REG_ERR_ADDR_HI 12'h03C
`define ILL_PWB_REG_FILL_CYCLES 12'h040
`define ILL_PWB_REG_START_CYCLES 12'h044
`define ILL_PWB_REG_STALL_CYCLES 12'h048
`define ILL_PWB_REG_BANDS 12'h04C

`define ILL_PWB_ID_VALUE 32'h5057_4231
`define ILL_PWB_VERSION_VALUE 32'h0000_0010

// Register fields
`define ILL_PWB_CTRL_RESUME 0
`define ILL_PWB_CTRL_FLUSH 1
`define ILL_PWB_CTRL_POP 2
`define ILL_PWB_STATUS_BUSY 0
`define ILL_PWB_STATUS_HALTED 1
`define ILL_PWB_STATUS_CHECKING 2
`define ILL_PWB_STATUS_QUEUE 7:4
`define ILL_PWB_STATUS_COMP 11:8
`define ILL_PWB_STATUS_SUBMIT 13:12
`define ILL_PWB_IRQ_DONE 0
`define ILL_PWB_IRQ_ABORT 1
`define ILL_PWB_IRQ_REFUSED 2
`define ILL_PWB_IRQ_IDLE 3
`define ILL_PWB_IRQ_W 4
`define ILL_PWB_COMP_CODE 3:0
`define ILL_PWB_COMP_ERR_RESP 5:4
`define ILL_PWB_COMP_ERR_WRITE 6
`define ILL_PWB_COMP_VALID 31
`define ILL_PWB_BANDS_ROWS 12:0
`define ILL_PWB_BANDS_COUNT 28:16

// Submit codes
`define ILL_PWB_SUBMIT_OK 2'd0
`define ILL_PWB_SUBMIT_FULL 2'd1
`define ILL_PWB_SUBMIT_ALIGN 2'd2

// Completion codes, lowest failing entry rule reported
`define ILL_PWB_CODE_W 4
`define ILL_PWB_CODE_DONE 4'd0
`define ILL_PWB_CODE_ANGLES 4'd1
`define ILL_PWB_CODE_SAMPLES 4'd2
`define ILL_PWB_CODE_ALIGN 4'd3
`define ILL_PWB_CODE_PITCH 4'd4
`define ILL_PWB_CODE_COLUMNS 4'd5
`define ILL_PWB_CODE_ROWS 4'd6
`define ILL_PWB_CODE_APERTURE 4'd7
`define ILL_PWB_CODE_OUT_STRIDE 4'd8
`define ILL_PWB_CODE_ADDRESS 4'd9
`define ILL_PWB_CODE_ROW_A 4'd10
`define ILL_PWB_CODE_COL_A 4'd11
`define ILL_PWB_CODE_ROW_FIT 4'd12
`define ILL_PWB_CODE_ABORTED 4'd15

// Descriptor byte offsets
`define ILL_PWB_DESC_BYTES 384
`define ILL_PWB_DESC_BEATS 24
`define ILL_PWB_DESC_TAG 9'h000
`define ILL_PWB_DESC_MODE 9'h004
`define ILL_PWB_DESC_CH_BASE_LO 9'h008
`define ILL_PWB_DESC_CH_BASE_HI 9'h00C
`define ILL_PWB_DESC_CH_LINE_STRIDE 9'h010
`define ILL_PWB_DESC_CH_ANGLE_STRIDE 9'h014
`define ILL_PWB_DESC_SAMPLES 9'h018
`define ILL_PWB_DESC_T0 9'h01C
`define ILL_PWB_DESC_PITCH 9'h020
`define ILL_PWB_DESC_X_FIRST 9'h024
`define ILL_PWB_DESC_COLUMNS 9'h028
`define ILL_PWB_DESC_ROWS 9'h02C
`define ILL_PWB_DESC_APERTURE 9'h030
`define ILL_PWB_DESC_OUT_BASE_LO 9'h040
`define ILL_PWB_DESC_OUT_BASE_HI 9'h044
`define ILL_PWB_DESC_OUT_STRIDE 9'h048
`define ILL_PWB_DESC_APOD 9'h060
`define ILL_PWB_DESC_ANGLE0 9'h080
`define ILL_PWB_DESC_ANGLE_BYTES 16
`define ILL_PWB_DESC_ORIGIN 0
`define ILL_PWB_DESC_ROW_A 4
`define ILL_PWB_DESC_COL_A 8

// Descriptor word fields
`define ILL_PWB_MODE_ANGLES 4:0
`define ILL_PWB_MODE_Q2 8
`define ILL_PWB_MODE_SHIFT 19:16
`define ILL_PWB_SAMPLES_NS 13:0
`define ILL_PWB_T0_VALUE 19:0
`define ILL_PWB_PITCH_P16 6:0
`define ILL_PWB_X_FIRST_X16 13:0
`define ILL_PWB_COLUMNS_NX 8:0
`define ILL_PWB_ROWS_FIRST 12:0
`define ILL_PWB_ROWS_NZ 28:16
`define ILL_PWB_APERTURE_FNUM 6:0
`define ILL_PWB_APERTURE_AMIN 22:16

// Job configuration, sequencer to datapath, held while a job runs
`define ILL_PWB_CFG_PITCH 6:0
`define ILL_PWB_CFG_Q2 7
`define ILL_PWB_CFG_SAMPLES 21:8
`define ILL_PWB_CFG_T0 41:22
`define ILL_PWB_CFG_AMIN16 54:42
`define ILL_PWB_CFG_SLOPE 68:55
`define ILL_PWB_CFG_ROUND 71:69
`define ILL_PWB_CFG_SHIFT 75:72
`define ILL_PWB_CFG_W 76

// Pass descriptor, sequencer to delay generator and compounder
`define ILL_PWB_PD_TX0 41:0
`define ILL_PWB_PD_TX1 83:42
`define ILL_PWB_PD_ROW_A 115:84
`define ILL_PWB_PD_ROW0 128:116
`define ILL_PWB_PD_ROWS 141:129
`define ILL_PWB_PD_XPOS 155:142
`define ILL_PWB_PD_LANE1 156
`define ILL_PWB_PD_HALF 157
`define ILL_PWB_PD_KLO 179:158
`define ILL_PWB_PD_PASS 186:180
`define ILL_PWB_PD_FIRST_ANGLE 187
`define ILL_PWB_PD_LAST_ANGLE 188
`define ILL_PWB_PD_HALF_LAST 189
`define ILL_PWB_PD_JOB_LAST 190
`define ILL_PWB_PD_W 191

// Fill descriptor, sequencer to DMA
`define ILL_PWB_FD_ADDR 39:0
`define ILL_PWB_FD_STRIDE 63:40
`define ILL_PWB_FD_KSTART 77:64
`define ILL_PWB_FD_COUNT 87:78
`define ILL_PWB_FD_HALF 88
`define ILL_PWB_FD_EMPTY 89
`define ILL_PWB_FD_W 90

// Output segment descriptor, sequencer to DMA
`define ILL_PWB_SD_ADDR0 39:0
`define ILL_PWB_SD_ADDR1 79:40
`define ILL_PWB_SD_LANE1 80
`define ILL_PWB_SD_ROWS 93:81
`define ILL_PWB_SD_JOB_LAST 94
`define ILL_PWB_SD_W 95

// Error report, DMA to sequencer
`define ILL_PWB_ERR_ADDR 39:0
`define ILL_PWB_ERR_RESP 41:40
`define ILL_PWB_ERR_WRITE 42
`define ILL_PWB_ERR_W 43

// Register unit, job queue and completion records
`define ILL_PWB_QUEUE_COUNT_W 4
`define ILL_PWB_COMP_COUNT_W 4
`define ILL_PWB_DONE_STATUS_W 7
`define ILL_PWB_SATURATED_W 21
`define ILL_PWB_BANDS_W 13
`define ILL_PWB_COUNTER_W 32
`define ILL_PWB_DESC_ALIGN_BITS 4

// DMA fill count, pixel packing and lane buffers
`define ILL_PWB_FD_COUNT_W 10
`define ILL_PWB_DMA_BEAT_PIXELS 8
`define ILL_PWB_DMA_LANE_BEATS 64

// Sequencer: angle fields and band plan entries, planner to issue
`define ILL_PWB_ANGLE_FIELDS_W 96
`define ILL_PWB_ANGLE_BUS_W 1536
`define ILL_PWB_ANGLE_ORIGIN 31:0
`define ILL_PWB_ANGLE_ROW_A 63:32
`define ILL_PWB_ANGLE_COL_A 95:64
`define ILL_PWB_PE_TX0 41:0
`define ILL_PWB_PE_KLO 63:42
`define ILL_PWB_PE_ANGLE 67:64
`define ILL_PWB_PE_ROW0 80:68
`define ILL_PWB_PE_ROWS 93:81
`define ILL_PWB_PE_FIRST_ANGLE 94
`define ILL_PWB_PE_LAST_ANGLE 95
`define ILL_PWB_PE_LAST_BAND 96
`define ILL_PWB_PE_W 97

// Tap array: sample windows, word fetches and the output queue
`define ILL_PWB_TAPS_WORD_W 18
`define ILL_PWB_TAPS_SELECT_W 5
`define ILL_PWB_TAPS_WINDOW_SAMPLES 32
`define ILL_PWB_TAPS_ROLES 3
`define ILL_PWB_TAPS_BANK_CHANNELS 8
`define ILL_PWB_TAPS_TAP_W 21
`define ILL_PWB_TAPS_TAP_SELECT 4:0
`define ILL_PWB_TAPS_TAP_FRAC 10:5
`define ILL_PWB_TAPS_TAP_WEIGHT 18:11
`define ILL_PWB_TAPS_TAP_OUTSIDE 19
`define ILL_PWB_TAPS_TAP_OUTSIDE_NEXT 20
`define ILL_PWB_TAPS_QUEUE_DEPTH 16

// Delay generator: step tests, offsets and the apodization reciprocal
`define ILL_PWB_STEPS 9
`define ILL_PWB_TEST_W 22
`define ILL_PWB_SLOT_W 8
`define ILL_PWB_DIST_W 14
`define ILL_PWB_RECIP_W 8
`define ILL_PWB_RECIP_INDEX_W 6
`define ILL_PWB_WINDOWS 12
`define ILL_PWB_ESTIMATE_W 5
`define ILL_PWB_EXCESS_W 20
`define ILL_PWB_SLOPE_SUM_W 26

`endif
