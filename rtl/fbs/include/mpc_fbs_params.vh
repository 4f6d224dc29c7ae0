// program word
localparam PROG_DEPTH = 2048;
localparam PROG_ADDR_W = 11;
localparam PC_W = 12;
localparam [PC_W-1:0] PC_OVERRUN = 12'h800;
localparam WORD_W = 65;
localparam PAYLOAD_W = 64;
localparam WORD_LAST_BIT = 64;
localparam KIND_MSB = 63;
localparam KIND_LSB = 62;
localparam [1:0] KIND_PULSE = 2'd0;
localparam [1:0] KIND_LAYER = 2'd1;
localparam [1:0] KIND_SHOT = 2'd2;
localparam [1:0] KIND_CONTROL = 2'd3;
localparam LAYER_LEN_MSB = 15;
localparam LAYER_LEN_LSB = 0;
localparam LEN_W = 16;
localparam SHOT_ID_MSB = 15;
localparam SHOT_ID_LSB = 0;
localparam SHOT_W = 16;

// the beat that makes Monywa-PCC discard an open layer, sent with tlast
localparam [PAYLOAD_W-1:0] CANCEL_BEAT = 64'hC000_0000_0000_0000;

// control word fields
localparam OP_MSB = 61;
localparam OP_LSB = 58;
localparam OP_W = 4;
localparam [OP_W-1:0] OP_MEASURE = 4'd1;
localparam [OP_W-1:0] OP_BRANCH = 4'd2;
localparam [OP_W-1:0] OP_JUMP = 4'd3;
localparam [OP_W-1:0] OP_CALL = 4'd4;
localparam [OP_W-1:0] OP_RET = 4'd5;
localparam [OP_W-1:0] OP_SETCNT = 4'd6;
localparam [OP_W-1:0] OP_LOOP = 4'd7;
localparam [OP_W-1:0] OP_WAIT = 4'd8;
localparam [OP_W-1:0] OP_HALT = 4'd9;
localparam MODE_MSB = 57;
localparam MODE_LSB = 56;
localparam [1:0] MODE_BIT = 2'd0;
localparam [1:0] MODE_PARITY = 2'd1;
localparam [1:0] MODE_MATCH = 2'd2;
localparam VALUE_BIT = 55;
localparam COUNTER_MSB = 53;
localparam COUNTER_LSB = 52;
localparam MASK_SEL_MSB = 50;
localparam MASK_SEL_LSB = 48;
localparam SLOT_MSB = 45;
localparam SLOT_LSB = 40;
localparam QUBIT_MSB = 36;
localparam QUBIT_LSB = 32;
localparam COUNT_MSB = 23;
localparam COUNT_LSB = 0;
localparam TARGET_MSB = 10;
localparam TARGET_LSB = 0;

// payload bits each opcode may set, kind and opcode included
localparam [PAYLOAD_W-1:0] FIELDS_BASE = 64'hFC00_0000_0000_0000;
localparam [PAYLOAD_W-1:0] FIELDS_MEASURE = FIELDS_BASE | 64'h0000_3F1F_0000_0000;
localparam [PAYLOAD_W-1:0] FIELDS_BRANCH_BIT = FIELDS_BASE | 64'h0380_3F00_0000_07FF;
localparam [PAYLOAD_W-1:0] FIELDS_BRANCH_PARITY = FIELDS_BASE | 64'h0387_0000_0000_07FF;
localparam [PAYLOAD_W-1:0] FIELDS_BRANCH_MATCH = FIELDS_BASE | 64'h0307_0000_0000_07FF;
localparam [PAYLOAD_W-1:0] FIELDS_TARGET = FIELDS_BASE | 64'h0000_0000_0000_07FF;
localparam [PAYLOAD_W-1:0] FIELDS_SETCNT = FIELDS_BASE | 64'h0030_0000_00FF_FFFF;
localparam [PAYLOAD_W-1:0] FIELDS_LOOP = FIELDS_BASE | 64'h0030_0000_0000_07FF;

// sequencer resources
localparam NUM_SLOTS = 64;
localparam SLOT_W = 6;
localparam NUM_QUBITS = 32;
localparam QUBIT_W = 5;
localparam QUEUE_DEPTH = 4;
localparam QUEUE_CNT_W = 3;
localparam RES_DEPTH = 128;
localparam RES_ADDR_W = 7;
localparam RES_CNT_W = 8;
localparam NUM_LOOP_COUNTERS = 4;
localparam LOOP_CNT_W = 24;
localparam STACK_DEPTH = 4;
localparam STACK_CNT_W = 3;
localparam NUM_MASKS = 8;
localparam MASK_SEL_W = 3;
localparam PENDING_CNT_W = 7;
localparam HORIZON_W = 24;
localparam TIME_W = 32;
localparam TIMEOUT_W = 30;

// readout and discriminator
localparam IQ_W = 16;
localparam WEIGHT_W = 16;
localparam THRESHOLD_W = 32;
localparam CAL_W = 64;
localparam CAL_WI_LSB = 0;
localparam CAL_WQ_LSB = 16;
localparam CAL_THR_LSB = 32;
localparam DSC_LATENCY = 3;

// result record
localparam REC_W = 64;
localparam REC_LOST_BIT = 63;
localparam REC_CANCELLED_BIT = 62;
localparam REC_STATE_BIT = 61;
localparam REC_QUBIT_MSB = 60;
localparam REC_QUBIT_LSB = 56;
localparam REC_SLOT_MSB = 55;
localparam REC_SLOT_LSB = 50;
localparam REC_SHOT_MSB = 47;
localparam REC_SHOT_LSB = 32;
localparam REC_I_MSB = 31;
localparam REC_I_LSB = 16;
localparam REC_Q_MSB = 15;
localparam REC_Q_LSB = 0;

// program errors
localparam ERR_CAUSE_W = 3;
localparam [ERR_CAUSE_W-1:0] ERR_NONE = 3'd0;
localparam [ERR_CAUSE_W-1:0] ERR_RESERVED = 3'd1;
localparam [ERR_CAUSE_W-1:0] ERR_EMPTY_SLOT = 3'd2;
localparam [ERR_CAUSE_W-1:0] ERR_OPEN_WAIT = 3'd3;
localparam [ERR_CAUSE_W-1:0] ERR_STACK_OVERFLOW = 3'd4;
localparam [ERR_CAUSE_W-1:0] ERR_STACK_UNDERFLOW = 3'd5;
localparam [ERR_CAUSE_W-1:0] ERR_PC_OVERRUN = 3'd6;

// apb
localparam APB_ADDR_W = 12;
localparam APB_DATA_W = 32;
localparam APB_STRB_W = 4;
