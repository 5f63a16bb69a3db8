package clm_pkg;

  // builds
  localparam int LARGE_HOSTS = 16;
  localparam int LARGE_PORTS = 8;
  localparam int LARGE_DEV_AW = 42;
  localparam int LARGE_FMAP_ENTRIES = 2048;
  localparam int LARGE_OWN_ENTRIES = 16384;

  localparam int SMALL_HOSTS = 4;
  localparam int SMALL_PORTS = 2;
  localparam int SMALL_DEV_AW = 38;
  localparam int SMALL_FMAP_ENTRIES = 512;
  localparam int SMALL_OWN_ENTRIES = 2048;

  // field widths, sized for the large build
  localparam int MAX_HOSTS = 16;
  localparam int MAX_PORTS = 8;
  localparam int HOST_W = 4;
  localparam int PORT_W = 3;
  localparam int HADDR_W = 52;
  localparam int AXI_ID_W = 8;
  localparam int DATA_W = 512;
  localparam int STRB_W = DATA_W / 8;
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFF_W = 6;
  localparam int DEV_AW_MAX = 42;
  localparam int LINE_AW = DEV_AW_MAX - LINE_OFF_W;
  localparam int MEM_ID_W = 6;
  localparam int TRK_ENTRIES = 64;
  localparam int TRK_IDX_W = 6;
  localparam int TRK_CNT_W = 7;
  localparam int TAGS = 64;
  localparam int TAG_W = 6;
  localparam int SLOTS = 64;
  localparam int SLOT_W = 6;
  localparam int MAX_LINES = 5;
  localparam int LINES_W = 3;
  localparam int MAX_BURST_BYTES = 256;
  localparam int LX_W = 11;
  localparam int DX_W = 14;
  localparam int WINDOWS = 8;
  localparam int WIN_W = 3;
  localparam int UNIT_SHIFT = 28;
  localparam int UNIT_W = HADDR_W - UNIT_SHIFT;
  localparam int LBASE_SHIFT = 16;
  localparam int LBASE_W = HADDR_W - LBASE_SHIFT;
  localparam int LEVEL_W = 2;
  localparam int TS_W = 32;
  localparam int PEND_W = 10;
  localparam int QLINES_W = 9;
  localparam int MOP_QUEUE = 4;
  localparam int WEIGHT_W = 8;
  localparam int CAP_W = 16;
  localparam int QUOTA_W = 7;
  localparam int SHARE_W = 9;
  localparam int THRESH_W = 10;
  localparam int APB_AW = 12;
  localparam int APB_DW = 32;
  localparam int CMD_TAG_W = 8;

  // extent size as log2 of bytes
  localparam int EXT_LOG_MIN = 16;
  localparam int EXT_LOG_MAX = 30;
  localparam int EXT_LOG_W = 5;
  localparam int EXT_LINE_W = EXT_LOG_MAX - LINE_OFF_W;

  // host interleave granule as log2 of bytes
  localparam int HGRAN_LOG_MIN = 8;
  localparam int HGRAN_LOG_MAX = 14;

  // channel interleave granule as log2 of bytes
  localparam int CGRAN_LOG_MIN = 8;
  localparam int CGRAN_LOG_MAX = 12;

  // reset values of the configuration
  localparam logic [EXT_LOG_W-1:0] EXT_LOG_RESET = 5'd16;
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = 8'd1;
  localparam logic [QUOTA_W-1:0] QUOTA_RESET = 7'd64;
  localparam logic [QUOTA_W-1:0] QUOTA_MIN = 7'd5;
  localparam logic [SHARE_W-1:0] ZERO_SHARE_RESET = 9'd32;
  localparam logic [THRESH_W-1:0] LEVEL1_RESET = 10'd32;
  localparam logic [THRESH_W-1:0] LEVEL2_RESET = 10'd64;
  localparam logic [THRESH_W-1:0] LEVEL3_RESET = 10'd96;

  // axi encodings
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // outcome of the host-side checks
  typedef enum logic [1:0] {
    DERR_NONE   = 2'd0,
    DERR_DECODE = 2'd1,
    DERR_BURST  = 2'd2,
    DERR_RANGE  = 2'd3
  } dec_err_e;

  // host window
  typedef struct packed {
    logic               enable;
    logic [UNIT_W-1:0]  base;
    logic [UNIT_W-1:0]  size;
    logic               ways3;
    logic [2:0]         ways_log;
    logic [3:0]         gran_log;
    logic [3:0]         pos;
    logic [LBASE_W-1:0] lbase;
  } win_cfg_t;

  // channel interleave
  typedef struct packed {
    logic [1:0] ports_log;
    logic [3:0] gran_log;
    logic       fold;
  } chan_cfg_t;

  // every port of the build, the smallest granule and no fold
  function automatic chan_cfg_t chan_reset(input int num_ports);
    chan_reset = '0;
    chan_reset.ports_log = 2'($clog2(num_ports));
    chan_reset.gran_log = 4'(CGRAN_LOG_MIN);
  endfunction

  // per-host qos
  typedef struct packed {
    logic [WEIGHT_W-1:0] weight;
    logic [CAP_W-1:0]    cap;
    logic [QUOTA_W-1:0]  quota;
  } qos_cfg_t;

  // positional, because icarus reads this package for the gate-level reset check and takes no
  // member names in a parameter's pattern
  localparam qos_cfg_t QOS_RESET = '{WEIGHT_RESET, '0, QUOTA_RESET};

  // quota limit table, entry i holding the quota less i - 1 lines, so that one cycle's
  // occupancy can be judged for a head of one to five lines after up to two frees
  localparam int LINE_COUNTS = 2 ** LINES_W;
  localparam int ROOM_W = QUOTA_W + 2;
  localparam int LIMIT_OFFSET = 1;

  typedef logic [LINE_COUNTS-1:0][ROOM_W-1:0] quota_limit_t;

  function automatic quota_limit_t quota_limits(input logic [QUOTA_W-1:0] quota);
    for (int i = 0; i < LINE_COUNTS; i++) begin
      quota_limits[i] = ROOM_W'(quota) + ROOM_W'(LIMIT_OFFSET) - ROOM_W'(i);
    end
  endfunction

  typedef struct packed {
    logic [THRESH_W-1:0] level1;
    logic [THRESH_W-1:0] level2;
    logic [THRESH_W-1:0] level3;
  } level_cfg_t;

  // forward map entry
  typedef struct packed {
    logic            valid;
    logic            rw;
    logic            owner;
    logic [DX_W-1:0] dx;
  } fmap_entry_t;

  localparam int FMAP_ENTRY_W = $bits(fmap_entry_t);

  // ownership table entry
  typedef enum logic [1:0] {
    OWN_FREE      = 2'd0,
    OWN_OWNED     = 2'd1,
    OWN_RELEASING = 2'd2
  } own_state_e;

  typedef struct packed {
    own_state_e           state;
    logic [HOST_W-1:0]    owner;
    logic [MAX_HOSTS-1:0] sharers;
  } own_entry_t;

  localparam int OWN_ENTRY_W = $bits(own_entry_t);

  // head piece of one ingress queue, offered to a port arbiter
  typedef struct packed {
    logic               write;
    logic               epoch;
    logic [LINES_W-1:0] lines;
    logic [TAG_W-1:0]   tag;
    logic [SLOT_W-1:0]  slot;
    logic [LINE_AW-1:0] line_addr;
  } piece_t;

  // one admitted line, arbiter to tracker
  typedef struct packed {
    logic               maint;
    logic               write;
    logic [HOST_W-1:0]  host;
    logic               epoch;
    logic [TAG_W-1:0]   tag;
    logic [SLOT_W-1:0]  slot;
    logic [LINE_AW-1:0] line_addr;
    logic [LEVEL_W-1:0] level;
  } line_req_t;

  // the fields of one tracker entry that the return path reads
  typedef struct packed {
    logic [HOST_W-1:0]  host;
    logic               epoch;
    logic [TAG_W-1:0]   tag;
    logic [SLOT_W-1:0]  slot;
    logic [LEVEL_W-1:0] level;
  } ret_entry_t;

  // one read line, memory port to host
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [SLOT_W-1:0]  slot;
    logic               error;
    logic [LEVEL_W-1:0] level;
    logic [DATA_W-1:0]  data;
  } ret_line_t;

  // one write line accepted by memory, memory port to host
  typedef struct packed {
    logic [HOST_W-1:0]  host;
    logic [TAG_W-1:0]   tag;
    logic [SLOT_W-1:0]  slot;
    logic [LEVEL_W-1:0] level;
  } wack_t;

  // write buffer line
  typedef struct packed {
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } wline_t;

  localparam int WLINE_W = $bits(wline_t);

  // error log
  typedef enum logic [1:0] {
    EVT_DECODE    = 2'd0,
    EVT_ISOLATION = 2'd1,
    EVT_POISON    = 2'd2,
    EVT_MEM_ERROR = 2'd3
  } evt_type_e;

  typedef struct packed {
    evt_type_e           kind;
    logic [HOST_W-1:0]   host;
    logic [PORT_W-1:0]   port;
    logic [AXI_ID_W-1:0] id;
    logic [HADDR_W-1:0]  addr;
  } log_evt_t;

  typedef struct packed {
    log_evt_t        evt;
    logic [TS_W-1:0] stamp;
  } log_entry_t;

  // management commands
  typedef enum logic [7:0] {
    OP_NOP             = 8'h00,
    OP_SET_EXTENT_SIZE = 8'h01,
    OP_SET_CHANNEL     = 8'h02,
    OP_SET_WINDOW      = 8'h03,
    OP_ADD_EXTENT      = 8'h04,
    OP_SHARE_EXTENT    = 8'h05,
    OP_RELEASE_EXTENT  = 8'h06,
    OP_SET_QOS         = 8'h07,
    OP_SET_ZERO_SHARE  = 8'h08,
    OP_SET_LOAD_LEVELS = 8'h09,
    OP_HOST_DOWN       = 8'h0A,
    OP_HOST_UP         = 8'h0B,
    OP_READ_LOG        = 8'h0C
  } opcode_e;

  typedef enum logic [3:0] {
    ST_OK          = 4'd0,
    ST_BAD_OPCODE  = 4'd1,
    ST_BAD_ARG     = 4'd2,
    ST_BUSY        = 4'd3,
    ST_NOT_EMPTY   = 4'd4,
    ST_NOT_FREE    = 4'd5,
    ST_NOT_MAPPED  = 4'd6,
    ST_HAS_SHARERS = 4'd7,
    ST_ALREADY     = 4'd8,
    ST_LOG_EMPTY   = 4'd9,
    ST_ZERO_FAIL   = 4'd10,
    ST_NOT_OWNED   = 4'd12
  } status_e;

  localparam int ARGS = 4;

  typedef struct packed {
    opcode_e              opcode;
    logic [CMD_TAG_W-1:0] tag;
    logic [ARGS*32-1:0]   args;
  } cmd_t;

  // slow operations handed to the maintenance engine
  typedef enum logic [1:0] {
    MOP_RELEASE_SHARER = 2'd0,
    MOP_RELEASE_OWNER  = 2'd1,
    MOP_HOST_DOWN      = 2'd2
  } mop_kind_e;

  typedef struct packed {
    mop_kind_e            kind;
    logic [HOST_W-1:0]    host;
    logic [LX_W-1:0]      lx;
    logic [DX_W-1:0]      dx;
    logic                 epoch;
    logic [CMD_TAG_W-1:0] tag;
  } mop_t;

  typedef struct packed {
    mop_t    op;
    status_e status;
  } mop_done_t;

  // ways = (ways3 ? 3 : 1) << ways_log
  function automatic logic [4:0] ways_count(input logic ways3, input logic [2:0] ways_log);
    logic [4:0] base;
    base = ways3 ? 5'd3 : 5'd1;
    return base << ways_log;
  endfunction

endpackage
