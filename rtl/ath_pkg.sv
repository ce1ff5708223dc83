// Shared widths, formats and register map of the ray stream reorderer
package ath_pkg;

  // Sizes
  localparam int unsigned N_SLOTS = 2048;
  localparam int unsigned SLOT_W = 11;
  localparam int unsigned COUNT_W = 12;  // 0..2048
  localparam int unsigned N_CTX = 4;
  localparam int unsigned CTX_W = 2;
  localparam int unsigned BATCH_MAX = 1024;
  localparam int unsigned BATCH_LEN_W = 11;  // 0..1024
  localparam int unsigned RUN_LEN = 16;
  localparam int unsigned PASS1_RUN_LEN = 128;
  localparam int unsigned MERGE_WAYS = 8;
  localparam int unsigned BYPASS_DEPTH = 32;
  localparam int unsigned PACKET_MAX = 16;
  localparam int unsigned N_RAY_INPUTS = 2;

  // Stream formats
  localparam int unsigned TDATA_W = 256;
  localparam int unsigned TUSER_W = 26;
  localparam int unsigned PAYLOAD_W = TDATA_W + TUSER_W;  // 282
  localparam int unsigned FLOAT_W = 32;
  localparam int unsigned RAY_ID_W = 16;
  localparam int unsigned FLAGS_W = 8;

  // TDATA float lanes
  localparam int unsigned LANE_ORIGIN_X = 0;
  localparam int unsigned LANE_ORIGIN_Y = 1;
  localparam int unsigned LANE_ORIGIN_Z = 2;
  localparam int unsigned LANE_DIR_X = 3;
  localparam int unsigned LANE_DIR_Y = 4;
  localparam int unsigned LANE_DIR_Z = 5;
  localparam int unsigned LANE_TMIN = 6;
  localparam int unsigned LANE_TMAX = 7;
  localparam int unsigned N_LANES = 8;

  // TUSER fields
  localparam int unsigned TUSER_ID_LSB = 0;
  localparam int unsigned TUSER_CTX_LSB = 16;
  localparam int unsigned TUSER_FLAGS_LSB = 18;
  localparam int unsigned FLAG_NAN = 4;
  localparam int unsigned FLAG_OCTANT_LSB = 5;

  typedef struct packed {
    logic [FLAGS_W-1:0] flags;
    logic [CTX_W-1:0] ctx;
    logic [RAY_ID_W-1:0] ray_id;
  } tuser_t;

  typedef struct packed {
    tuser_t user;
    logic [TDATA_W-1:0] data;
  } payload_t;

  // Binary16 payload of the FP16 build
  localparam int unsigned FLOAT_EXP_W = 8;
  localparam int unsigned FLOAT_MANT_W = 23;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned HALF_EXP_W = 5;
  localparam int unsigned HALF_MANT_W = 10;
  localparam int unsigned HALF_DATA_W = N_LANES * HALF_W;  // 128
  localparam int unsigned HALF_PAYLOAD_W = HALF_DATA_W + TUSER_W;  // 154

  typedef struct packed {
    logic sign;
    logic [FLOAT_EXP_W-1:0] exponent;
    logic [FLOAT_MANT_W-1:0] mantissa;
  } float_t;

  typedef struct packed {
    logic sign;
    logic [HALF_EXP_W-1:0] exponent;
    logic [HALF_MANT_W-1:0] mantissa;
  } half_t;

  typedef struct packed {
    tuser_t user;
    logic [HALF_DATA_W-1:0] data;
  } half_payload_t;

  // Width of a stored ray in either build
  function automatic int unsigned store_width(bit payload_fp16);
    return payload_fp16 ? HALF_PAYLOAD_W : PAYLOAD_W;
  endfunction

  // Key and pair
  localparam int unsigned CELL_W = 10;
  localparam int unsigned MORTON_W = 3 * CELL_W;  // 30
  localparam int unsigned OCTANT_W = 3;
  localparam int unsigned KEY_W = CTX_W + OCTANT_W + MORTON_W;  // 35
  localparam int unsigned PAIR_W = KEY_W + SLOT_W;  // 46
  localparam int unsigned EXP_W = 8;
  localparam int unsigned BASE_W = 24;

  // Direction-bin keys: {ctx, octant, face, dir[2b-1:0], morton[29:2b+2]}
  localparam int unsigned FACE_W = 2;
  localparam int unsigned DIR_BITS_W = 3;
  localparam int unsigned DIR_BITS_MIN = 1;
  localparam int unsigned DIR_BITS_MAX = 5;

  // CTX_KEY.MODE; the value 3 is refused by the register file
  localparam int unsigned KEY_MODE_W = 2;

  typedef enum logic [KEY_MODE_W-1:0] {
    KEY_ORIGIN    = 2'd0,
    KEY_DIRECTION = 2'd1,
    KEY_TREELET   = 2'd2
  } key_mode_e;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [CELL_W-1:0] cell_t;

  // Treelet keys: {ctx, octant, treelet[4:0], morton[29:5]}
  localparam int unsigned N_TREELETS = 16;
  localparam int unsigned TREELET_INDEX_W = 4;
  localparam int unsigned TREELET_W = 5;
  localparam logic [TREELET_W-1:0] TREELET_NONE = 5'd31;
  localparam int unsigned N_AXES = 3;

  // One treelet table entry, a box in cells of its owner's grid. Axis 0 is x.
  typedef struct packed {
    logic enable;
    logic [CTX_W-1:0] owner;
    cell_t [N_AXES-1:0] low;
    cell_t [N_AXES-1:0] high;
  } treelet_entry_t;  // 63 bits

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [OCTANT_W-1:0] octant;
    logic [MORTON_W-1:0] morton;
  } key_t;

  typedef struct packed {
    key_t  key;
    slot_t slot;
  } pair_t;

  // Per-context state
  typedef enum logic [1:0] {
    CTX_DISABLED = 2'd0,
    CTX_ACTIVE   = 2'd1,
    CTX_ABORTING = 2'd2,
    CTX_SAVING   = 2'd3
  } ctx_state_e;

  // Close marker causes, as they travel from ingest to the batch unit
  typedef enum logic [1:0] {
    MARK_FLUSH = 2'd0,
    MARK_ABORT = 2'd1,
    MARK_SAVE  = 2'd2
  } mark_cause_e;

  // Batch close causes, as reported to the counters
  typedef enum logic [2:0] {
    CLOSE_FILL     = 3'd0,
    CLOSE_MARKER   = 3'd1,
    CLOSE_TIMEOUT  = 3'd2,
    CLOSE_PRESSURE = 3'd3,
    CLOSE_STANDING = 3'd4
  } close_cause_e;

  // Software commands, from the register file to the context unit. The hit-flush command
  // (CMD opcode 7) goes straight to the hit gather instead
  typedef enum logic [2:0] {
    CMD_ENABLE  = 3'd0,
    CMD_DISABLE = 3'd1,
    CMD_FLUSH   = 3'd2,
    CMD_ABORT   = 3'd3,
    CMD_SAVE    = 3'd4,
    CMD_RESTORE = 3'd5
  } cmd_e;

  // Ingest heads, in round-robin order
  localparam int unsigned N_INGEST_HEADS = 4;

  typedef enum logic [1:0] {
    HEAD_RAY0    = 2'd0,
    HEAD_RAY1    = 2'd1,
    HEAD_RESTORE = 2'd2,
    HEAD_MARK    = 2'd3
  } ingest_head_e;

  // Ingest to keygen: a ray's key inputs, or a close marker
  typedef struct packed {
    logic marker;
    mark_cause_e cause;
    logic [CTX_W-1:0] ctx;
    slot_t slot;
    logic nan;
    logic [FLOAT_W-1:0] dir_x;
    logic [FLOAT_W-1:0] dir_y;
    logic [FLOAT_W-1:0] dir_z;
    logic [FLOAT_W-1:0] origin_x;
    logic [FLOAT_W-1:0] origin_y;
    logic [FLOAT_W-1:0] origin_z;
  } kg_in_t;

  // Keygen to batch
  typedef struct packed {
    logic marker;
    mark_cause_e cause;
    logic [CTX_W-1:0] ctx;
    logic nan;
    pair_t pair;
  } kg_out_t;

  // Bypass FIFO entry, batch to dispatch
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [OCTANT_W-1:0] octant;
    slot_t slot;
  } byp_elem_t;

  // Sort path element: batch to rungen, rungen to runmem, runmem to dispatch
  typedef struct packed {
    logic  batch_last;
    pair_t pair;
  } sort_elem_t;

  // Merge tree element; run_last ends a merged run, empty marks a leaf with no run
  typedef struct packed {
    logic  empty;
    logic  run_last;
    pair_t pair;
  } merge_elem_t;

  // Store read latency from request to data, in cycles
  localparam int unsigned STORE_RD_LAT = 3;

  // Hit return path
  localparam int unsigned HIT_DATA_W = 128;
  localparam int unsigned HIT_USER_W = 42;
  localparam int unsigned HIT_REC_W = HIT_DATA_W + HIT_USER_W;  // 170
  localparam int unsigned SHADER_W = 16;
  localparam int unsigned HIT_KEY_W = CTX_W + SHADER_W;  // 18
  localparam int unsigned HIT_ENTRIES = 256;
  localparam int unsigned HIT_ENTRY_W = 8;
  localparam int unsigned HIT_BINS = 32;
  localparam int unsigned HIT_BIN_W = 5;
  localparam int unsigned HIT_NBINS_W = 6;  // 0..32
  // Every bin slot keeps one reserved entry, so at most 224 entries hold hits
  localparam int unsigned HIT_HELD_MAX = HIT_ENTRIES - HIT_BINS;  // 224
  localparam int unsigned HIT_COUNT_W = 8;  // 0..224
  localparam int unsigned HIT_PACKET_MAX = 16;
  localparam int unsigned HIT_THRESHOLD_MIN = 16;
  localparam int unsigned HIT_THRESHOLD_MAX = HIT_HELD_MAX;
  localparam int unsigned HIT_TIMEOUT_W = 16;

  // Hit TUSER fields
  localparam int unsigned HIT_TUSER_ID_LSB = 0;
  localparam int unsigned HIT_TUSER_CTX_LSB = 16;
  localparam int unsigned HIT_TUSER_SHADER_LSB = 18;
  localparam int unsigned HIT_TUSER_FLAGS_LSB = 34;

  typedef struct packed {
    logic [FLAGS_W-1:0] flags;
    logic [SHADER_W-1:0] shader;
    logic [CTX_W-1:0] ctx;
    logic [RAY_ID_W-1:0] ray_id;
  } hit_user_t;

  typedef struct packed {
    hit_user_t user;
    logic [HIT_DATA_W-1:0] data;
  } hit_rec_t;

  // Hit key: context, then shader ID
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [SHADER_W-1:0] shader;
  } hit_key_t;

  typedef logic [HIT_ENTRY_W-1:0] hit_entry_t;

  // One bin of a closed hit batch, as handed to the drain
  typedef struct packed {
    hit_key_t key;
    logic [HIT_COUNT_W-1:0] count;
    hit_entry_t head;
  } hit_bin_t;

  // Hit batch hand-over causes, in priority order for the counters. Code 4 is unused, and
  // its counter address reads 0.
  typedef enum logic [2:0] {
    HIT_CLOSE_FILL     = 3'd0,
    HIT_CLOSE_FLUSH    = 3'd1,
    HIT_CLOSE_STANDING = 3'd2,
    HIT_CLOSE_BINS     = 3'd3,
    HIT_CLOSE_TIMEOUT  = 3'd5
  } hit_close_e;

  // Save record and AXI4 master
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned RECORD_BEATS = 3;
  localparam int unsigned RECORD_BYTES = 48;
  localparam int unsigned RECORD_COUNT_W = 16;
  localparam int unsigned AXI_BURST_MAX = 16;  // beats
  localparam int unsigned AXI_OUTSTANDING = 4;  // bursts per engine
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned AXI_PAGE_BYTES = 4096;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [2:0] AXI_PROT_DATA = 3'b000;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Register map (byte addresses, 12-bit APB address)
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_THRESHOLD = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_TIMEOUT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_WATERMARK = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_PREFIX = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_CMD = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_SAVE_ADDR = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_RESTORE_ADDR = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_RESTORE_COUNT = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_SAVE_RECORDS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_RESTORE_RECORDS = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_FREE_COUNT = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_HIT_THRESHOLD = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_HIT_TIMEOUT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_HIT_STATUS = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_HIT_HELD = 12'h054;

  // Per-context block at 0x100 + 0x20 * context
  localparam logic [APB_ADDR_W-1:0] REG_CTX_BASE = 12'h100;
  localparam int unsigned REG_CTX_STRIDE = 'h20;
  localparam logic [APB_ADDR_W-1:0] REG_CTX_CFG = 12'h00;
  localparam logic [APB_ADDR_W-1:0] REG_CTX_EXP = 12'h04;
  localparam logic [APB_ADDR_W-1:0] REG_CTX_BASE_X = 12'h08;
  localparam logic [APB_ADDR_W-1:0] REG_CTX_BASE_Y = 12'h0C;
  localparam logic [APB_ADDR_W-1:0] REG_CTX_BASE_Z = 12'h10;
  localparam logic [APB_ADDR_W-1:0] REG_CTX_QUOTA = 12'h14;
  localparam logic [APB_ADDR_W-1:0] REG_CTX_OCC = 12'h18;
  localparam logic [APB_ADDR_W-1:0] REG_CTX_KEY = 12'h1C;
  localparam int unsigned CTX_CFG_BYPASS_BIT = 0;
  localparam int unsigned CTX_CFG_PORT_BIT = 1;
  localparam int unsigned CTX_CFG_STATE_LSB = 4;

  // Treelet table: TREE_LO at 0x300 + 8 * entry, TREE_HI at 0x304 + 8 * entry
  localparam logic [APB_ADDR_W-1:0] REG_TREE_BASE = 12'h300;
  localparam int unsigned REG_TREE_STRIDE = 8;
  localparam logic [APB_ADDR_W-1:0] REG_TREE_LO = 12'h0;
  localparam logic [APB_ADDR_W-1:0] REG_TREE_HI = 12'h4;
  localparam int unsigned TREE_OWNER_LSB = 30;
  localparam int unsigned TREE_ENABLE_BIT = 31;

  // Counters, read-only, cleared by CTRL.COUNTER_CLEAR
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RAYS_IN = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RAYS_OUT = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PACKETS = 12'h208;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_FULL_PACKETS = 12'h20C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RAYS_DROPPED = 12'h210;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_NAN_RAYS = 12'h214;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CLOSE_FILL = 12'h218;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CLOSE_MARKER = 12'h21C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CLOSE_TIMEOUT = 12'h220;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CLOSE_PRESSURE = 12'h224;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CLOSE_STANDING = 12'h228;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_IN_STALL = 12'h22C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_OUT_STALL = 12'h230;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RAYS_SAVED = 12'h234;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RAYS_RESTORED = 12'h238;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HITS_IN = 12'h240;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HITS_OUT = 12'h244;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HIT_PACKETS = 12'h248;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HITS_DROPPED = 12'h24C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HIT_CLOSE_FILL = 12'h250;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HIT_CLOSE_FLUSH = 12'h254;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HIT_CLOSE_STANDING = 12'h258;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HIT_CLOSE_BINS = 12'h25C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HIT_CLOSE_TIMEOUT = 12'h264;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HIT_OUT_STALL = 12'h268;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RAYS_IN1 = 12'h26C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_IN1_STALL = 12'h270;
  localparam int unsigned REG_CNT_INDEX_W = 5;  // words 0x200 to 0x27C

  // ID: "AT", then the release as major and minor version
  localparam logic [15:0] ID_CODE = 16'h4154;
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [7:0] ID_MINOR = 8'd5;
  localparam logic [31:0] ID_VALUE = {ID_CODE, ID_MAJOR, ID_MINOR};

  // Interrupt status bits
  localparam int unsigned IRQ_ABORT_DONE_LSB = 0;  // one per context
  localparam int unsigned IRQ_SAVE_DONE_LSB = 4;  // one per context
  localparam int unsigned IRQ_RESTORE_DONE = 8;
  localparam int unsigned IRQ_SAVE_ERROR = 9;
  localparam int unsigned IRQ_RESTORE_ERROR = 10;
  localparam int unsigned IRQ_CMD_ERROR = 11;
  localparam int unsigned IRQ_RAY_DROPPED = 12;
  localparam int unsigned IRQ_NAN_RAY = 13;
  localparam int unsigned IRQ_STRAY_B = 14;  // write response with no write burst due
  localparam int unsigned IRQ_STRAY_R = 15;  // read beat with no read burst due
  localparam int unsigned IRQ_WRONG_PORT = 16;  // ray on the input that does not own its context
  localparam int unsigned IRQ_W = 17;

  // Register reset values
  localparam logic [BATCH_LEN_W-1:0] THRESHOLD_RESET = 11'd1024;
  localparam logic [15:0] TIMEOUT_RESET = 16'd0;
  localparam logic [COUNT_W-1:0] WATERMARK_RESET = 12'd64;
  localparam logic [4:0] PREFIX_RESET = 5'd0;
  localparam logic [COUNT_W-1:0] QUOTA_MIN_RESET = 12'd0;
  localparam logic [COUNT_W-1:0] QUOTA_MAX_RESET = 12'd2048;
  localparam logic [HIT_COUNT_W-1:0] HIT_THRESHOLD_RESET = 8'd128;
  localparam logic [HIT_TIMEOUT_W-1:0] HIT_TIMEOUT_RESET = 16'd0;
  localparam logic [DIR_BITS_W-1:0] DIR_BITS_RESET = 3'd3;
  localparam cell_t TREE_LOW_RESET = 10'd1023;
  localparam cell_t TREE_HIGH_RESET = 10'd0;

endpackage
