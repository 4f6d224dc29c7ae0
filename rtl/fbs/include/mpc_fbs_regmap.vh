// global registers
localparam [11:0] ADDR_ID = 12'h000;
localparam [11:0] ADDR_VERSION = 12'h004;
localparam [11:0] ADDR_CTRL = 12'h008;
localparam [11:0] ADDR_STATUS = 12'h00C;
localparam [11:0] ADDR_START_PC = 12'h010;
localparam [11:0] ADDR_RECOVER_PC = 12'h014;
localparam [11:0] ADDR_TIMEOUT = 12'h018;
localparam [11:0] ADDR_IRQ_STATUS = 12'h01C;
localparam [11:0] ADDR_IRQ_ENABLE = 12'h020;
localparam [11:0] ADDR_ERROR_PC = 12'h024;
localparam [11:0] ADDR_ERROR_CAUSE = 12'h028;
localparam [11:0] ADDR_PROG_ADDR = 12'h030;
localparam [11:0] ADDR_PROG_DATA0 = 12'h034;
localparam [11:0] ADDR_PROG_DATA1 = 12'h038;
localparam [11:0] ADDR_PROG_DATA2 = 12'h03C;
localparam [11:0] ADDR_CNT_SHOTS = 12'h040;
localparam [11:0] ADDR_CNT_RECORDS = 12'h044;
localparam [11:0] ADDR_CNT_LOST = 12'h048;
localparam [11:0] ADDR_CNT_CANCELLED = 12'h04C;
localparam [11:0] ADDR_CNT_UNEXPECTED = 12'h050;
localparam [11:0] ADDR_CNT_BRANCH_WAIT = 12'h054;
localparam [11:0] ADDR_CNT_STREAM_STALL = 12'h058;

// arrays: mask m at MASK_BASE + 8m, pattern m at PATTERN_BASE + 8m, qubit q at CAL_BASE + 8q
localparam [11:0] ADDR_MASK_BASE = 12'h100;
localparam [11:0] ADDR_PATTERN_BASE = 12'h140;
localparam [11:0] ADDR_CAL_BASE = 12'h200;
localparam [11:0] ADDR_ARRAY_STRIDE = 12'h008;

// values
localparam [31:0] ID_VALUE = 32'h4D46_4253;
localparam [31:0] VERSION_VALUE = 32'h0001_0000;

// CTRL bits
localparam CTRL_START_BIT = 0;
localparam CTRL_STOP_BIT = 1;
localparam CTRL_ABANDON_BIT = 2;

// STATUS bits
localparam STATUS_IDLE_BIT = 0;
localparam STATUS_RUNNING_BIT = 1;
localparam STATUS_WAITING_BIT = 2;
localparam STATUS_ERROR_BIT = 3;
localparam STATUS_DONE_BIT = 4;
localparam STATUS_START_PENDING_BIT = 5;
localparam STATUS_PENDING_LSB = 8;

// interrupt bits
localparam IRQ_W = 4;
localparam IRQ_DONE_BIT = 0;
localparam IRQ_LOST_BIT = 1;
localparam IRQ_UNEXPECTED_BIT = 2;
localparam IRQ_ERROR_BIT = 3;
