package clm_tb_pkg;

  // bus widths
  localparam int LINE_BYTES = 64;
  localparam int LINE_BITS = 512;
  localparam int HOST_ADDR_BITS = 52;
  localparam int WINDOWS = 8;
  localparam int MAX_HOSTS = 16;
  localparam int MAX_PORTS = 8;
  localparam int TRACKERS = 64;

  // axi encodings
  localparam int BURST_FIXED = 0;
  localparam int BURST_INCR = 1;
  localparam int BURST_WRAP = 2;
  localparam int RESP_OKAY = 0;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_DECERR = 3;

  // register offsets
  localparam int REG_ID = 'h000;
  localparam int REG_BUILD = 'h004;
  localparam int REG_STATUS = 'h008;
  localparam int REG_LOST = 'h00C;
  localparam int REG_INT_STATUS = 'h010;
  localparam int REG_INT_ENABLE = 'h014;
  localparam int REG_ARG0 = 'h020;
  localparam int REG_CMD = 'h030;
  localparam int REG_RESP = 'h040;
  localparam int REG_RESP_DATA0 = 'h044;
  localparam int REG_RESP_POP = 'h054;
  localparam int REG_COMP = 'h060;
  localparam int REG_COMP_DATA = 'h064;
  localparam int REG_COMP_POP = 'h068;
  localparam bit [31:0] ID_VALUE = 32'h434C_4D01;

  // interrupt bits
  localparam int INT_COMP = 0;
  localparam int INT_LOG = 1;
  localparam int INT_LOST = 2;
  localparam int INT_CMD_OVF = 3;
  localparam int INT_RESP = 4;

  // opcodes
  localparam int OP_SET_EXTENT_SIZE = 'h01;
  localparam int OP_SET_CHANNEL = 'h02;
  localparam int OP_SET_WINDOW = 'h03;
  localparam int OP_ADD_EXTENT = 'h04;
  localparam int OP_SHARE_EXTENT = 'h05;
  localparam int OP_RELEASE_EXTENT = 'h06;
  localparam int OP_SET_QOS = 'h07;
  localparam int OP_SET_ZERO_SHARE = 'h08;
  localparam int OP_SET_LOAD_LEVELS = 'h09;
  localparam int OP_HOST_DOWN = 'h0A;
  localparam int OP_HOST_UP = 'h0B;
  localparam int OP_READ_LOG = 'h0C;

  // statuses
  localparam int ST_OK = 0;
  localparam int ST_BAD_OPCODE = 1;
  localparam int ST_BAD_ARG = 2;
  localparam int ST_BUSY = 3;
  localparam int ST_NOT_EMPTY = 4;
  localparam int ST_NOT_FREE = 5;
  localparam int ST_NOT_MAPPED = 6;
  localparam int ST_HAS_SHARERS = 7;
  localparam int ST_ALREADY = 8;
  localparam int ST_LOG_EMPTY = 9;
  localparam int ST_ZERO_FAIL = 10;
  localparam int ST_NOT_OWNED = 12;

  // log entry types
  localparam int EVT_DECODE = 0;
  localparam int EVT_ISOLATION = 1;
  localparam int EVT_POISON = 2;
  localparam int EVT_MEM_ERROR = 3;

  // management sizes
  localparam int CMD_QUEUE_DEPTH = 8;
  localparam int RESP_FIFO_DEPTH = 8;
  localparam int COMP_FIFO_DEPTH = 8;
  localparam int ENGINE_QUEUE_DEPTH = 4;
  localparam int LOG_DEPTH = 64;

  typedef bit [LINE_BITS-1:0] line_t;
  typedef bit [LINE_BYTES-1:0] strb_t;
  typedef bit [63:0] addr_t;

  `include "clm_tb_util.svh"
  `include "clm_tb_model.svh"
  `include "clm_tb_exec.svh"
  `include "clm_tb_scoreboard.svh"
  `include "clm_tb_host.svh"
  `include "clm_tb_dram.svh"
  `include "clm_tb_fm.svh"
  `include "clm_tb_env.svh"
  `include "clm_tb_tests.svh"
  `include "clm_tb_tests_churn.svh"
  `include "clm_tb_tests_ops.svh"
  `include "clm_tb_tests_exec.svh"
  `include "clm_tb_tests_qos.svh"
  `include "clm_tb_tests_reset.svh"

endpackage
