module clm_mgmt_apb_view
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

  logic [APB_DW-1:0] slave_prdata;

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
      .o_prdata     (slave_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_irq        (o_irq),
      .i_init_done  (i_init_done),
      .i_engine_busy(i_engine_busy),
      .i_log_count  (i_log_count),
      .i_lost       (i_lost),
      .i_lost_event (i_lost_event),
      .o_cmd_valid  (o_cmd_valid),
      .o_cmd        (o_cmd),
      .i_cmd_pop    (i_cmd_pop),
      .o_resp_full  (o_resp_full),
      .i_resp_push  (i_resp_push),
      .i_resp       (i_resp),
      .o_comp_full  (o_comp_full),
      .i_comp_push  (i_comp_push),
      .i_comp       (i_comp)
  );

  // an apb master takes PRDATA only in the access phase of a read, once PREADY is high
  assign o_prdata = (i_psel && i_penable && !i_pwrite && o_pready) ? slave_prdata : '0;

endmodule
