package clm_mgmt_pkg;

  import clm_pkg::*;

  // register offsets
  localparam logic [APB_AW-1:0] REG_ID = 12'h000;
  localparam logic [APB_AW-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_AW-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_AW-1:0] REG_LOST = 12'h00C;
  localparam logic [APB_AW-1:0] REG_INT_STATUS = 12'h010;
  localparam logic [APB_AW-1:0] REG_INT_ENABLE = 12'h014;
  localparam logic [APB_AW-1:0] REG_ARG0 = 12'h020;
  localparam logic [APB_AW-1:0] REG_ARG1 = 12'h024;
  localparam logic [APB_AW-1:0] REG_ARG2 = 12'h028;
  localparam logic [APB_AW-1:0] REG_ARG3 = 12'h02C;
  localparam logic [APB_AW-1:0] REG_CMD = 12'h030;
  localparam logic [APB_AW-1:0] REG_RESP = 12'h040;
  localparam logic [APB_AW-1:0] REG_RESP_DATA0 = 12'h044;
  localparam logic [APB_AW-1:0] REG_RESP_DATA1 = 12'h048;
  localparam logic [APB_AW-1:0] REG_RESP_DATA2 = 12'h04C;
  localparam logic [APB_AW-1:0] REG_RESP_DATA3 = 12'h050;
  localparam logic [APB_AW-1:0] REG_RESP_POP = 12'h054;
  localparam logic [APB_AW-1:0] REG_COMP = 12'h060;
  localparam logic [APB_AW-1:0] REG_COMP_DATA = 12'h064;
  localparam logic [APB_AW-1:0] REG_COMP_POP = 12'h068;

  localparam logic [APB_DW-1:0] ID_VALUE = 32'h434C_4D01;

  // queue sizes
  localparam int CMD_DEPTH = 8;
  localparam int RESP_DEPTH = 8;
  localparam int COMP_DEPTH = 8;
  localparam int QUEUE_CNT_W = 4;
  localparam int LOG_DEPTH = 64;
  localparam int LOG_PTR_W = 6;
  localparam int LOG_CNT_W = 7;
  localparam int LOST_W = 32;

  // interrupt status bits
  localparam int INT_COMP = 0;
  localparam int INT_LOG = 1;
  localparam int INT_LOST = 2;
  localparam int INT_CMD_OVF = 3;
  localparam int INT_RESP = 4;
  localparam int INT_W = 5;

  localparam int LOG_ENTRY_W = $bits(log_entry_t);

  // executor states
  typedef enum logic [4:0] {
    E_IDLE,
    E_CHECK,
    E_FMAP_READ,
    E_FMAP_ISSUE,
    E_FMAP_WAIT,
    E_FMAP_DATA,
    E_FMAP_CHECK,
    E_OWN_READ,
    E_OWN_WAIT,
    E_OWN_DATA,
    E_OWN_CHECK,
    E_COMMIT,
    E_RELEASE,
    E_RELEASE_PUSH,
    E_DOWN_PUSH,
    E_UP_CLEAR,
    E_WIN_START,
    E_WIN_WAIT,
    E_LOG_DATA,
    E_RESP,
    E_FINISH,
    E_FINISH_WAIT,
    E_FINISH_DATA,
    E_FINISH_WRITE,
    E_FINISH_PUSH
  } exec_state_e;

  // one response of the executor
  typedef struct packed {
    status_e              status;
    logic [CMD_TAG_W-1:0] tag;
    logic [7:0]           opcode;
    log_entry_t           entry;
  } resp_t;

  // one completion record of a slow command
  typedef struct packed {
    status_e              status;
    logic [CMD_TAG_W-1:0] tag;
    logic [7:0]           opcode;
    logic [HOST_W-1:0]    host;
    logic [DX_W-1:0]      dx;
    logic [LX_W-1:0]      lx;
  } comp_t;

endpackage
