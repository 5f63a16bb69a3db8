module clm_mgmt_apb
  import clm_pkg::*;
  import clm_mgmt_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 8,
    parameter int DEV_AW = 42
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb slave
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [APB_AW-1:0] i_paddr,
    input  logic [APB_DW-1:0] i_pwdata,
    output logic [APB_DW-1:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,
    output logic              o_irq,

    // status
    input logic                 i_init_done,
    input logic                 i_engine_busy,
    input logic [LOG_CNT_W-1:0] i_log_count,
    input logic [   LOST_W-1:0] i_lost,
    input logic                 i_lost_event,

    // command queue
    output logic o_cmd_valid,
    output cmd_t o_cmd,
    input  logic i_cmd_pop,

    // responses
    output logic  o_resp_full,
    input  logic  i_resp_push,
    input  resp_t i_resp,

    // completion records
    output logic  o_comp_full,
    input  logic  i_comp_push,
    input  comp_t i_comp
);

  localparam logic [APB_DW-1:0] BUILD_VALUE = {8'd0, 8'(DEV_AW), 8'(NUM_PORTS), 8'(NUM_HOSTS)};

  logic                                access;
  logic                                write_access;
  logic                                read_access;

  logic  [       ARGS-1:0][APB_DW-1:0] arg_r;
  logic  [      INT_W-1:0]             int_enable_r;
  logic                                lost_flag_r;
  logic                                cmd_ovf_flag_r;
  logic  [      INT_W-1:0]             int_status;

  logic                                cmd_push;
  logic                                cmd_full;
  logic                                cmd_empty;
  logic  [QUEUE_CNT_W-1:0]             cmd_count;
  cmd_t                                cmd_new;

  logic                                resp_pop;
  logic                                resp_empty;
  logic  [QUEUE_CNT_W-1:0]             resp_count;
  resp_t                               resp_fifo_data;
  resp_t                               resp_head;

  logic                                comp_pop;
  logic                                comp_empty;
  logic  [QUEUE_CNT_W-1:0]             comp_count;
  comp_t                               comp_fifo_data;
  comp_t                               comp_head;

  logic                                known;
  logic                                read_only;
  logic                                refused;
  logic  [     APB_DW-1:0]             read_data;
  logic                                ready_r;

  // an access waits with pready low until the reset ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_r <= 1'b0;
    else ready_r <= 1'b1;
  end

  assign access         = i_psel && i_penable && ready_r;
  assign write_access   = access && i_pwrite;
  assign read_access    = access && !i_pwrite;

  // command queue
  assign cmd_new.opcode = opcode_e'(i_pwdata[7:0]);
  assign cmd_new.tag    = i_pwdata[15:8];
  assign cmd_new.args   = arg_r;
  assign cmd_push       = write_access && (i_paddr == REG_CMD) && !cmd_full;

  clm_fifo #(
      .WIDTH($bits(cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cmd_push),
      .i_data (cmd_new),
      .o_full (cmd_full),
      .i_pop  (i_cmd_pop),
      .o_data (o_cmd),
      .o_empty(cmd_empty),
      .o_count(cmd_count)
  );

  assign o_cmd_valid = !cmd_empty;

  // response fifo
  assign resp_pop = write_access && (i_paddr == REG_RESP_POP) && !resp_empty;

  clm_fifo #(
      .WIDTH($bits(resp_t)),
      .DEPTH(RESP_DEPTH)
  ) u_resp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_resp_push),
      .i_data (i_resp),
      .o_full (o_resp_full),
      .i_pop  (resp_pop),
      .o_data (resp_fifo_data),
      .o_empty(resp_empty),
      .o_count(resp_count)
  );

  // completion fifo
  assign comp_pop = write_access && (i_paddr == REG_COMP_POP) && !comp_empty;

  clm_fifo #(
      .WIDTH($bits(comp_t)),
      .DEPTH(COMP_DEPTH)
  ) u_comp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_comp_push),
      .i_data (i_comp),
      .o_full (o_comp_full),
      .i_pop  (comp_pop),
      .o_data (comp_fifo_data),
      .o_empty(comp_empty),
      .o_count(comp_count)
  );

  // fifo storage is not reset, so an empty fifo reads as zero
  assign resp_head = resp_empty ? '0 : resp_fifo_data;
  assign comp_head = comp_empty ? '0 : comp_fifo_data;

  // writable registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arg_r          <= '0;
      int_enable_r   <= '0;
      lost_flag_r    <= 1'b0;
      cmd_ovf_flag_r <= 1'b0;
    end else begin
      if (write_access) begin
        case (i_paddr)
          REG_ARG0:       arg_r[0] <= i_pwdata;
          REG_ARG1:       arg_r[1] <= i_pwdata;
          REG_ARG2:       arg_r[2] <= i_pwdata;
          REG_ARG3:       arg_r[3] <= i_pwdata;
          REG_INT_ENABLE: int_enable_r <= i_pwdata[INT_W-1:0];
          default:        ;
        endcase
      end

      // sticky bits, a new event wins over a clear in the same cycle
      if (i_lost_event) begin
        lost_flag_r <= 1'b1;
      end else if (write_access && (i_paddr == REG_INT_STATUS) && i_pwdata[INT_LOST]) begin
        lost_flag_r <= 1'b0;
      end

      if (write_access && (i_paddr == REG_CMD) && cmd_full) begin
        cmd_ovf_flag_r <= 1'b1;
      end else if (write_access && (i_paddr == REG_INT_STATUS) && i_pwdata[INT_CMD_OVF]) begin
        cmd_ovf_flag_r <= 1'b0;
      end
    end
  end

  // interrupt
  always_comb begin
    int_status              = '0;
    int_status[INT_COMP]    = !comp_empty;
    int_status[INT_LOG]     = (i_log_count != '0);
    int_status[INT_LOST]    = lost_flag_r;
    int_status[INT_CMD_OVF] = cmd_ovf_flag_r;
    int_status[INT_RESP]    = !resp_empty;
  end

  assign o_irq = |(int_status & int_enable_r);

  // register read and access rules
  always_comb begin
    known     = 1'b1;
    read_only = 1'b0;
    read_data = '0;
    case (i_paddr)
      REG_ID: begin
        read_only = 1'b1;
        read_data = ID_VALUE;
      end
      REG_BUILD: begin
        read_only = 1'b1;
        read_data = BUILD_VALUE;
      end
      REG_STATUS: begin
        read_only        = 1'b1;
        read_data[0]     = i_init_done;
        read_data[7:4]   = cmd_count;
        read_data[11:8]  = resp_count;
        read_data[15:12] = comp_count;
        read_data[22:16] = i_log_count;
        read_data[24]    = i_engine_busy;
      end
      REG_LOST: begin
        read_only = 1'b1;
        read_data = i_lost;
      end
      REG_INT_STATUS: read_data[INT_W-1:0] = int_status;
      REG_INT_ENABLE: read_data[INT_W-1:0] = int_enable_r;
      REG_ARG0:       read_data = arg_r[0];
      REG_ARG1:       read_data = arg_r[1];
      REG_ARG2:       read_data = arg_r[2];
      REG_ARG3:       read_data = arg_r[3];
      REG_CMD:        ;
      REG_RESP: begin
        read_only        = 1'b1;
        read_data[0]     = !resp_empty;
        read_data[7:4]   = resp_head.status;
        read_data[15:8]  = resp_head.tag;
        read_data[23:16] = resp_head.opcode;
      end
      REG_RESP_DATA0: begin
        read_only        = 1'b1;
        read_data[1:0]   = resp_head.entry.evt.kind;
        read_data[7:4]   = resp_head.entry.evt.host;
        read_data[10:8]  = resp_head.entry.evt.port;
        read_data[23:16] = resp_head.entry.evt.id;
      end
      REG_RESP_DATA1: begin
        read_only = 1'b1;
        read_data = resp_head.entry.evt.addr[31:0];
      end
      REG_RESP_DATA2: begin
        read_only       = 1'b1;
        read_data[19:0] = resp_head.entry.evt.addr[HADDR_W-1:32];
      end
      REG_RESP_DATA3: begin
        read_only = 1'b1;
        read_data = resp_head.entry.stamp;
      end
      REG_RESP_POP:   ;
      REG_COMP: begin
        read_only        = 1'b1;
        read_data[0]     = !comp_empty;
        read_data[7:4]   = comp_head.status;
        read_data[15:8]  = comp_head.tag;
        read_data[23:16] = comp_head.opcode;
        read_data[27:24] = comp_head.host;
      end
      REG_COMP_DATA: begin
        read_only        = 1'b1;
        read_data[13:0]  = comp_head.dx;
        read_data[26:16] = comp_head.lx;
      end
      REG_COMP_POP:   ;
      default:        known = 1'b0;
    endcase
  end

  assign refused   = !known || (i_pwrite && read_only) ||
                     (i_pwrite && (i_paddr == REG_CMD) && cmd_full);
  assign o_pready = ready_r;
  assign o_pslverr = access && refused;
  assign o_prdata = (read_access && known) ? read_data : '0;

`ifndef SYNTHESIS
  a_cmd_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_pop |-> !cmd_empty);
  a_resp_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resp_push |-> !o_resp_full);
  a_resp_pop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (resp_pop && o_resp_full) |=> !o_resp_full);
  a_comp_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_comp_push |-> !o_comp_full);
  a_refused_write_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (write_access && refused) |-> !cmd_push);
  a_log_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_log_count <= LOG_CNT_W'(LOG_DEPTH));
`endif

endmodule
