// global registers
localparam [11:0] ADDR_ID = 12'h000;
localparam [11:0] ADDR_CAP = 12'h004;
localparam [11:0] ADDR_CTRL = 12'h008;
localparam [11:0] ADDR_STATUS = 12'h00C;
localparam [11:0] ADDR_IRQ_STATUS = 12'h010;
localparam [11:0] ADDR_IRQ_ENABLE = 12'h014;
localparam [11:0] ADDR_TRIP_CTRL = 12'h018;
localparam [11:0] ADDR_TRIP_STATUS = 12'h01C;
localparam [11:0] ADDR_THERM_LIMIT0 = 12'h020;
localparam [11:0] ADDR_LEAD = 12'h030;
localparam [11:0] ADDR_COOLDOWN = 12'h034;
localparam [11:0] ADDR_DEFER_MAX = 12'h038;
localparam [11:0] ADDR_SHIFT = 12'h03C;
localparam [11:0] ADDR_CNT_ADMITTED = 12'h040;
localparam [11:0] ADDR_CNT_DEFERRED = 12'h044;
localparam [11:0] ADDR_CNT_ABORTED = 12'h048;
localparam [11:0] ADDR_CNT_UNDERRUN = 12'h04C;
localparam [11:0] ADDR_CNT_FORMAT = 12'h050;
localparam [11:0] ADDR_CNT_TRIP = 12'h054;
localparam [11:0] ADDR_LOG_STATUS = 12'h060;
localparam [11:0] ADDR_LOG_POP = 12'h064;
localparam [11:0] ADDR_LOG_DATA0 = 12'h070;
localparam [11:0] ADDR_TIME_LO = 12'h080;
localparam [11:0] ADDR_TIME_HI = 12'h084;
localparam [11:0] ADDR_VERSION = 12'h088;

// per-stage blocks, stage s at ADDR_STAGE_BASE + s * ADDR_STAGE_STRIDE
localparam [11:0] ADDR_STAGE_BASE = 12'h100;
localparam [11:0] ADDR_STAGE_STRIDE = 12'h080;
localparam [6:0] OFS_BUDGET_LO = 7'h00;
localparam [6:0] OFS_BUDGET_HI = 7'h04;
localparam [6:0] OFS_C1 = 7'h08;
localparam [6:0] OFS_C2 = 7'h0C;
localparam [6:0] OFS_BIAS_XY = 7'h10;
localparam [6:0] OFS_BIAS_FLUX = 7'h14;
localparam [6:0] OFS_BIAS_RO = 7'h18;
localparam [6:0] OFS_TRIM_BASE = 7'h1C;
localparam [6:0] OFS_TRIM_GAIN = 7'h20;
localparam [6:0] OFS_TRIM_SHIFT = 7'h24;
localparam [6:0] OFS_TRIM_LIMIT_LO = 7'h28;
localparam [6:0] OFS_TRIM_LIMIT_HI = 7'h2C;
localparam [6:0] OFS_MODEL_LO = 7'h30;
localparam [6:0] OFS_MODEL_HI = 7'h34;
localparam [6:0] OFS_H1_LO = 7'h38;
localparam [6:0] OFS_H1_HI = 7'h3C;
localparam [6:0] OFS_H2_LO = 7'h40;
localparam [6:0] OFS_H2_HI = 7'h44;
localparam [6:0] OFS_TRIM_LO = 7'h48;
localparam [6:0] OFS_TRIM_HI = 7'h4C;
localparam [6:0] OFS_LIFETIME_LO = 7'h50;
localparam [6:0] OFS_LIFETIME_HI = 7'h54;

// coefficient table, word for stage s and channel c at ADDR_COEF_BASE + 4 * (64 * s + c)
localparam [11:0] ADDR_COEF_BASE = 12'h400;

// fields
localparam [31:0] ID_VALUE = 32'h4D50_4343;
localparam [31:0] VERSION_VALUE = 32'h0001_0000;
localparam CTRL_ENABLE = 0;
localparam CTRL_COMMIT = 1;
localparam CTRL_FLUSH = 2;
localparam CAP_SECTION2 = 0;
localparam CAP_TRIM = 1;
localparam CAP_LOG = 2;
localparam STATUS_TRIPPED = 0;
localparam STATUS_COMMIT_PENDING = 1;
localparam STATUS_DROPPING = 2;
localparam STATUS_IDLE = 3;
localparam STATUS_RUNNING = 4;
localparam IRQ_DEFER = 0;
localparam IRQ_ABORT = 1;
localparam IRQ_TRIP = 2;
localparam IRQ_UNDERRUN = 3;
localparam IRQ_FORMAT = 4;
localparam IRQ_LOG = 5;
localparam IRQ_LOG_LOST = 6;
localparam IRQ_COMMIT_DONE = 7;
localparam NUM_IRQ = 8;
localparam TRIP_CTRL_DROOP_EN = 0;
localparam TRIP_CTRL_OVERCURRENT_EN = 1;
localparam TRIP_CTRL_THERM_EN = 2;
localparam TRIP_CTRL_READOUT_EXCEPT = 3;
localparam TRIP_CTRL_CLEAR = 8;
localparam TRIP_STATUS_TRIPPED = 0;
localparam TRIP_STATUS_SOURCE_LSB = 1;
localparam TRIP_STATUS_OVER_LSB = 4;
localparam TRIP_STATUS_LIVE_LSB = 8;

// reset values
localparam [15:0] RESET_LEAD = 16'd64;
localparam [15:0] RESET_COOLDOWN = 16'd256;
localparam [7:0] RESET_DEFER_MAX = 8'd4;
localparam [15:0] RESET_THERM_LIMIT = 16'hFFFF;
