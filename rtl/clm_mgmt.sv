module clm_mgmt
  import clm_pkg::*;
  import clm_mgmt_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 8,
    parameter int DEV_AW = 42,
    parameter int FMAP_ENTRIES = 2048,
    parameter int OWN_ENTRIES = 16384,
    localparam int LOG_SOURCES = NUM_HOSTS + 2 * NUM_PORTS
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

    // configuration
    output logic       [EXT_LOG_W-1:0]              o_ext_log,
    output chan_cfg_t                               o_chan,
    output win_cfg_t   [NUM_HOSTS-1:0][WINDOWS-1:0] o_win,
    output qos_cfg_t   [NUM_HOSTS-1:0]              o_qos,
    output level_cfg_t                              o_levels,
    output logic       [  SHARE_W-1:0]              o_zero_share,
    output logic       [NUM_HOSTS-1:0]              o_stop,
    output logic       [NUM_HOSTS-1:0]              o_restart,

    // extent map
    input  logic                        i_init_done,
    input  logic        [NUM_HOSTS-1:0] i_epoch,
    output logic                        o_upd_valid,
    output logic                        o_upd_write,
    output logic                        o_upd_flip,
    output logic        [   HOST_W-1:0] o_upd_host,
    output logic        [     LX_W-1:0] o_upd_lx,
    output fmap_entry_t                 o_upd_entry,
    input  fmap_entry_t                 i_upd_rdata,
    output logic                        o_own_valid,
    output logic                        o_own_write,
    output logic        [     DX_W-1:0] o_own_dx,
    output own_entry_t                  o_own_wdata,
    input  own_entry_t                  i_own_rdata,

    // maintenance engine
    output logic                                o_op_valid,
    output mop_t                                o_op,
    input  logic                                i_op_ready,
    input  logic                                i_done_valid,
    input  mop_done_t                           i_done,
    output logic                                o_done_ready,
    input  logic      [NUM_HOSTS-1:0]           i_host_pending,
    input  logic      [MOP_QUEUE-1:0]           i_pend_valid,
    input  logic      [MOP_QUEUE-1:0][DX_W-1:0] i_pend_dx,

    // error log sources
    input logic     [LOG_SOURCES-1:0] i_log_valid,
    input log_evt_t [LOG_SOURCES-1:0] i_log_evt
);

  logic                       cmd_valid;
  cmd_t                       cmd;
  logic                       cmd_pop;
  logic                       resp_full;
  logic                       resp_push;
  resp_t                      resp;
  logic                       comp_full;
  logic                       comp_push;
  comp_t                      comp;
  logic                       engine_busy;

  logic       [LOG_CNT_W-1:0] log_count;
  logic                       log_pop;
  log_entry_t                 log_head;
  logic       [   LOST_W-1:0] lost;
  logic                       lost_event;

  clm_mgmt_apb #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_PORTS(NUM_PORTS),
      .DEV_AW   (DEV_AW)
  ) u_apb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_irq        (o_irq),
      .i_init_done  (i_init_done),
      .i_engine_busy(engine_busy),
      .i_log_count  (log_count),
      .i_lost       (lost),
      .i_lost_event (lost_event),
      .o_cmd_valid  (cmd_valid),
      .o_cmd        (cmd),
      .i_cmd_pop    (cmd_pop),
      .o_resp_full  (resp_full),
      .i_resp_push  (resp_push),
      .i_resp       (resp),
      .o_comp_full  (comp_full),
      .i_comp_push  (comp_push),
      .i_comp       (comp)
  );

  clm_mgmt_exec #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_PORTS   (NUM_PORTS),
      .DEV_AW      (DEV_AW),
      .FMAP_ENTRIES(FMAP_ENTRIES),
      .OWN_ENTRIES (OWN_ENTRIES)
  ) u_exec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cmd_valid   (cmd_valid),
      .i_cmd         (cmd),
      .o_cmd_pop     (cmd_pop),
      .i_resp_full   (resp_full),
      .o_resp_push   (resp_push),
      .o_resp        (resp),
      .i_comp_full   (comp_full),
      .o_comp_push   (comp_push),
      .o_comp        (comp),
      .i_log_count   (log_count),
      .o_log_pop     (log_pop),
      .i_log_head    (log_head),
      .o_ext_log     (o_ext_log),
      .o_chan        (o_chan),
      .o_win         (o_win),
      .o_qos         (o_qos),
      .o_levels      (o_levels),
      .o_zero_share  (o_zero_share),
      .o_stop        (o_stop),
      .o_restart     (o_restart),
      .o_engine_busy (engine_busy),
      .i_init_done   (i_init_done),
      .i_epoch       (i_epoch),
      .o_upd_valid   (o_upd_valid),
      .o_upd_write   (o_upd_write),
      .o_upd_flip    (o_upd_flip),
      .o_upd_host    (o_upd_host),
      .o_upd_lx      (o_upd_lx),
      .o_upd_entry   (o_upd_entry),
      .i_upd_rdata   (i_upd_rdata),
      .o_own_valid   (o_own_valid),
      .o_own_write   (o_own_write),
      .o_own_dx      (o_own_dx),
      .o_own_wdata   (o_own_wdata),
      .i_own_rdata   (i_own_rdata),
      .o_op_valid    (o_op_valid),
      .o_op          (o_op),
      .i_op_ready    (i_op_ready),
      .i_done_valid  (i_done_valid),
      .i_done        (i_done),
      .o_done_ready  (o_done_ready),
      .i_host_pending(i_host_pending),
      .i_pend_valid  (i_pend_valid),
      .i_pend_dx     (i_pend_dx)
  );

  clm_mgmt_log #(
      .SOURCES(LOG_SOURCES)
  ) u_log (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_evt_valid (i_log_valid),
      .i_evt       (i_log_evt),
      .i_pop       (log_pop),
      .o_head      (log_head),
      .o_count     (log_count),
      .o_lost      (lost),
      .o_lost_event(lost_event)
  );

endmodule
