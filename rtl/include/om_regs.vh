// register offsets in bytes
localparam [11:0] OM_REG_ID = 12'h000;
localparam [11:0] OM_REG_VERSION = 12'h004;
localparam [11:0] OM_REG_GEOMETRY = 12'h008;
localparam [11:0] OM_REG_CTRL = 12'h00C;
localparam [11:0] OM_REG_STATUS = 12'h010;
localparam [11:0] OM_REG_SHAPE = 12'h014;
localparam [11:0] OM_REG_BUBBLE = 12'h018;
localparam [11:0] OM_REG_SCRUB = 12'h01C;
localparam [11:0] OM_REG_CMD_BASE_LO = 12'h020;
localparam [11:0] OM_REG_CMD_BASE_HI = 12'h024;
localparam [11:0] OM_REG_CMD_SIZE = 12'h028;
localparam [11:0] OM_REG_CMD_PROD = 12'h02C;
localparam [11:0] OM_REG_CMD_CONS = 12'h030;
localparam [11:0] OM_REG_HALT_INFO = 12'h034;
localparam [11:0] OM_REG_CPL_BASE_LO = 12'h040;
localparam [11:0] OM_REG_CPL_BASE_HI = 12'h044;
localparam [11:0] OM_REG_CPL_SIZE = 12'h048;
localparam [11:0] OM_REG_CPL_PROD = 12'h04C;
localparam [11:0] OM_REG_CPL_CONS = 12'h050;
localparam [11:0] OM_REG_INT_STATUS = 12'h060;
localparam [11:0] OM_REG_INT_ENABLE = 12'h064;
localparam [11:0] OM_REG_INT_COALESCE = 12'h068;
localparam [11:0] OM_REG_URPF_DISCARD_LO = 12'h070;
localparam [11:0] OM_REG_URPF_DISCARD_HI = 12'h074;
localparam [11:0] OM_REG_ECMP_WINDOW = 12'h078;
localparam [11:0] OM_REG_ECMP_SEED = 12'h07C;
localparam [11:0] OM_REG_ECMP_GEOMETRY = 12'h080;
localparam [11:0] OM_REG_ACL_CTRL = 12'h084;
localparam [11:0] OM_REG_ACL_GEOMETRY = 12'h088;
localparam [11:0] OM_REG_COUNTER_BASE = 12'h100;
localparam [11:0] OM_REG_ERRLOG_STATUS = 12'h200;
localparam [11:0] OM_REG_ERRLOG_DATA0 = 12'h204;
localparam [11:0] OM_REG_ERRLOG_DATA1 = 12'h208;
localparam [11:0] OM_REG_ERRLOG_POP = 12'h20C;
localparam [11:0] OM_REG_UELOG_PENDING = 12'h220;
localparam [11:0] OM_REG_UELOG_BASE = 12'h240;

// register values
localparam [31:0] OM_ID_VALUE = 32'h4F4C504D;
localparam [31:0] OM_VERSION_VALUE = 32'h0001_0003;

// CTRL fields
localparam OM_CTRL_LOOKUP_EN = 0;
localparam OM_CTRL_RING_EN = 1;
localparam OM_CTRL_RING_RESET = 2;
localparam OM_CTRL_RING_RESTART = 3;

// STATUS fields
localparam OM_STATUS_INIT_DONE = 0;
localparam OM_STATUS_RING_HALTED = 1;
localparam OM_STATUS_RING_RESET_DONE = 2;
localparam OM_STATUS_RING_IDLE = 3;
localparam OM_STATUS_PIPE_EMPTY = 4;

// interrupt causes
localparam OM_INT_COMPLETION = 0;
localparam OM_INT_RING_HALT = 1;
localparam OM_INT_CPL_WRITE_ERROR = 2;
localparam OM_INT_ECC_CORRECTED = 3;
localparam OM_INT_ECC_UNCORRECTABLE = 4;
localparam OM_INT_LOG_OVERFLOW = 5;
localparam OM_INT_SHAPE_REFUSED = 6;
localparam OM_INT_RING_RESET_DONE = 7;
localparam OM_INT_CAUSES = 8;

// counters, 64 bits each at OM_REG_COUNTER_BASE + 8 * index
localparam OM_CNT_LOOKUPS = 0;
localparam OM_CNT_HITS = 1;
localparam OM_CNT_MISSES = 2;
localparam OM_CNT_POISONED = 3;
localparam OM_CNT_SPT_ANSWERS = 4;
localparam OM_CNT_STALL_CREDIT = 5;
localparam OM_CNT_STALL_BUBBLE = 6;
localparam OM_CNT_STALL_DISABLED = 7;
localparam OM_CNT_COMMANDS = 8;
localparam OM_CNT_NODE_WORDS = 9;
localparam OM_CNT_CORRECTED = 10;
localparam OM_CNT_UNCORRECTABLE = 11;
localparam OM_CNT_SCRUB_PASSES = 12;
localparam OM_CNT_URPF_CHECKED = 13;
localparam OM_CNT_URPF_FAILS = 14;
localparam OM_CNT_URPF_UNKNOWN = 15;
localparam OM_CNT_STALL_SECOND_SLOT = 16;
localparam OM_CNT_ECMP_RESOLVED = 17;
localparam OM_CNT_ECMP_EMPTY = 18;
localparam OM_CNT_ACL_CLASSIFIED = 19;
localparam OM_CNT_ACL_MATCHES = 20;
localparam OM_CNT_ACL_NO_MATCH = 21;
localparam OM_CNT_ACL_POISONED = 22;
localparam OM_COUNTERS = 23;

// discard range of source results, empty (first above last) after reset
localparam [19:0] OM_DISCARD_LO_RESET = 20'hFFFFF;
localparam [19:0] OM_DISCARD_HI_RESET = 20'h00000;

// ECMP_WINDOW fields
localparam OM_ECMP_WINDOW_ENABLE = 0;
localparam OM_ECMP_WINDOW_BASE_MSB = 19;
localparam OM_ECMP_WINDOW_BASE_LSB = 12;

// ACL_CTRL and ACL_GEOMETRY fields
localparam OM_ACL_CTRL_ENABLE = 0;
localparam OM_ACL_GEOM_LEVELS_LSB = 0;
localparam OM_ACL_GEOM_WORD_BITS_LSB = 4;
localparam OM_ACL_GEOM_BANKS_LSB = 8;
localparam OM_ACL_GEOM_ROW_BITS_LSB = 16;

// RAM identifiers in the error logs
localparam OM_RAM_BITS = 5;
localparam [4:0] OM_RAM_LEVEL0 = 5'd0;
localparam [4:0] OM_RAM_RECORD = 5'd8;
localparam [4:0] OM_RAM_DISP = 5'd9;
localparam [4:0] OM_RAM_VDEF = 5'd10;
localparam [4:0] OM_RAM_GROUP = 5'd11;
localparam [4:0] OM_RAM_MEMBER = 5'd12;
localparam [4:0] OM_RAM_ACL_ROOT = 5'd13;
localparam [4:0] OM_RAM_ACL_LEVEL0 = 5'd14;
localparam [4:0] OM_RAM_ACL_RULE = 5'd22;
localparam OM_RAMS = 23;

// ERRLOG_DATA0 and ERRLOG_DATA1 fields; bits 3:0 of DATA1 keep the codes of earlier releases and read 15 for an ACL RAM
localparam OM_ERRLOG_ADDR_LSB = 0;
localparam OM_ERRLOG_SYND_LSB = 20;
localparam OM_ERRLOG_CW_LSB = 28;
localparam OM_ERRLOG_RAM_OLD_LSB = 0;
localparam OM_ERRLOG_KIND_LSB = 4;
localparam OM_ERRLOG_SCRUB_BIT = 6;
localparam OM_ERRLOG_RAM_LSB = 8;
localparam OM_ERRLOG_VALID_BIT = 31;
localparam [3:0] OM_ERRLOG_RAM_OLD_ACL = 4'd15;

// error kinds
localparam [1:0] OM_ERRK_CORRECTED = 2'd0;
localparam [1:0] OM_ERRK_UNCORRECTABLE = 2'd1;
localparam [1:0] OM_ERRK_FORMAT = 2'd2;
localparam [1:0] OM_ERRK_MAP_FAULT = 2'd3;
