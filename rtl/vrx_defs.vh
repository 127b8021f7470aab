// Shared widths, encodings and record layouts
`ifndef VRX_DEFS_VH
`define VRX_DEFS_VH

// Sample indices
`define VRX_INDEX_W 32
`define VRX_INDEX_MOD 32'hC000_0000
`define VRX_SLOT_W 13
`define VRX_RING_WORD_W 20
`define VRX_TIMESTAMP_W 64

// FFT words
`define VRX_FFT_AW 12
`define VRX_FFT_WORD_W 32
`define VRX_FFT_EXP_W 4
`define VRX_POWER_W 32
`define VRX_TOTAL_W 44

// Job types
`define VRX_TYPE_SEARCH 3'd0
`define VRX_TYPE_SYNC 3'd1
`define VRX_TYPE_HEADER 3'd2
`define VRX_TYPE_TRAINING 3'd3
`define VRX_TYPE_PAYLOAD 3'd4

// Operand load modes
`define VRX_MODE_ROTATE 2'd0
`define VRX_MODE_UP 2'd1
`define VRX_MODE_DOWN 2'd2

// Channel states
`define VRX_STATE_IDLE 3'd0
`define VRX_STATE_SEARCH 3'd1
`define VRX_STATE_ALIGN 3'd2
`define VRX_STATE_SYNC 3'd3
`define VRX_STATE_DOWN 3'd4
`define VRX_STATE_HEADER 3'd5
`define VRX_STATE_TRAINING 3'd6
`define VRX_STATE_PAYLOAD 3'd7

// Output burst types
`define VRX_BURST_META 2'd0
`define VRX_BURST_LLR 2'd1
`define VRX_BURST_EQ 2'd2
`define VRX_BURST_END 2'd3

// End status codes
`define VRX_END_OK 8'd0
`define VRX_END_OVERFLOW 8'd1
`define VRX_END_OVERRUN 8'd2
`define VRX_END_CAPTURE 8'd3
`define VRX_END_DISABLED 8'd4

// Abort causes
`define VRX_ABORT_OVERWRITE 2'd0
`define VRX_ABORT_OVERRUN 2'd1
`define VRX_ABORT_CANCEL 2'd2

// Output reservation
`define VRX_LLR_FIFO_DEPTH 256
`define VRX_META_BEATS 4
`define VRX_PACKET_RESERVE 8'd5

// Job descriptor
`define VRX_JOB_W 148
`define VRX_JOB_CH 2:0
`define VRX_JOB_GEN 3
`define VRX_JOB_TYPE 6:4
`define VRX_JOB_MODE 8:7
`define VRX_JOB_LOG2N 12:9
`define VRX_JOB_RATE 14:13
`define VRX_JOB_START 46:15
`define VRX_JOB_SLOT 59:47
`define VRX_JOB_FREQ 91:60
`define VRX_JOB_PHASE 123:92
`define VRX_JOB_AUX 139:124
`define VRX_JOB_RESERVE 147:140

// Auxiliary field of OFDM jobs
`define VRX_AUX_PAIR 4:0
`define VRX_AUX_PAIR_W 5
`define VRX_AUX_MOD 1:0
`define VRX_AUX_LAST 2
`define VRX_AUX_EQ_CAPTURE 3
// TRAIN_INDEX 0 and 1: first pair at nu_c; 2 and 3: second pair at the corrected nu.
// Its low bit alone selects the job's work in vrx_ofdm (keep Y1, or form Z and H).
`define VRX_AUX_TRAIN_INDEX 5:4
`define VRX_AUX_TRAIN_ODD 4
`define VRX_AUX_TRAIN_INDEX_HIGH 5
`define VRX_AUX_LLR_SHIFT 10:6

// Modulation codes
`define VRX_MOD_BPSK 2'd0
`define VRX_MOD_QPSK 2'd1
`define VRX_MOD_QAM16 2'd2

// Peak record
`define VRX_PK_W 233
`define VRX_PK_CH 2:0
`define VRX_PK_GEN 3
`define VRX_PK_TYPE 6:4
`define VRX_PK_MODE 8:7
`define VRX_PK_LOG2N 12:9
`define VRX_PK_EXP 16:13
`define VRX_PK_BIN 28:17
`define VRX_PK_PAR 29
`define VRX_PK_P_PEAK 61:30
`define VRX_PK_P_LEFT 93:62
`define VRX_PK_P_RIGHT 125:94
`define VRX_PK_TOTAL 169:126
`define VRX_PK_FRAC 185:170
`define VRX_PK_FRAC_W 16
`define VRX_PK_EARLY 216:186
`define VRX_PK_EARLY_W 31
`define VRX_PK_GROUP 226:217
`define VRX_PK_GROUP_W 10
`define VRX_PK_OTHER 232:227
`define VRX_PK_OTHER_W 6

// Shared reciprocal
`define VRX_RECIP_IN_W 31
`define VRX_RECIP_FRAC_W 11
`define VRX_RECIP_EXP_W 5

// OFDM symbol record
`define VRX_OF_W 64
`define VRX_OF_CH 2:0
`define VRX_OF_GEN 3
`define VRX_OF_TYPE 6:4
`define VRX_OF_AUX 22:7
`define VRX_OF_ZERO_H 23
`define VRX_OF_BEATS 31:24
`define VRX_OF_FINE 47:32
`define VRX_OF_DRIFT 63:48

`endif
