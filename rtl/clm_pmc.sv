module clm_pmc
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = LARGE_HOSTS,
    parameter int NUM_PORTS = LARGE_PORTS,
    parameter int DEV_AW = LARGE_DEV_AW,
    parameter int FMAP_ENTRIES = LARGE_FMAP_ENTRIES,
    parameter int OWN_ENTRIES = LARGE_OWN_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // host ports, axi4 slaves
    input  logic [NUM_HOSTS-1:0]               i_h_awvalid,
    output logic [NUM_HOSTS-1:0]               o_h_awready,
    input  logic [NUM_HOSTS-1:0][AXI_ID_W-1:0] i_h_awid,
    input  logic [NUM_HOSTS-1:0][ HADDR_W-1:0] i_h_awaddr,
    input  logic [NUM_HOSTS-1:0][         7:0] i_h_awlen,
    input  logic [NUM_HOSTS-1:0][         2:0] i_h_awsize,
    input  logic [NUM_HOSTS-1:0][         1:0] i_h_awburst,
    input  logic [NUM_HOSTS-1:0]               i_h_awlock,
    input  logic [NUM_HOSTS-1:0]               i_h_wvalid,
    output logic [NUM_HOSTS-1:0]               o_h_wready,
    input  logic [NUM_HOSTS-1:0][  DATA_W-1:0] i_h_wdata,
    input  logic [NUM_HOSTS-1:0][  STRB_W-1:0] i_h_wstrb,
    input  logic [NUM_HOSTS-1:0]               i_h_wlast,
    output logic [NUM_HOSTS-1:0]               o_h_bvalid,
    input  logic [NUM_HOSTS-1:0]               i_h_bready,
    output logic [NUM_HOSTS-1:0][AXI_ID_W-1:0] o_h_bid,
    output logic [NUM_HOSTS-1:0][         1:0] o_h_bresp,
    output logic [NUM_HOSTS-1:0][ LEVEL_W-1:0] o_h_buser,
    input  logic [NUM_HOSTS-1:0]               i_h_arvalid,
    output logic [NUM_HOSTS-1:0]               o_h_arready,
    input  logic [NUM_HOSTS-1:0][AXI_ID_W-1:0] i_h_arid,
    input  logic [NUM_HOSTS-1:0][ HADDR_W-1:0] i_h_araddr,
    input  logic [NUM_HOSTS-1:0][         7:0] i_h_arlen,
    input  logic [NUM_HOSTS-1:0][         2:0] i_h_arsize,
    input  logic [NUM_HOSTS-1:0][         1:0] i_h_arburst,
    input  logic [NUM_HOSTS-1:0]               i_h_arlock,
    output logic [NUM_HOSTS-1:0]               o_h_rvalid,
    input  logic [NUM_HOSTS-1:0]               i_h_rready,
    output logic [NUM_HOSTS-1:0][AXI_ID_W-1:0] o_h_rid,
    output logic [NUM_HOSTS-1:0][  DATA_W-1:0] o_h_rdata,
    output logic [NUM_HOSTS-1:0][         1:0] o_h_rresp,
    output logic [NUM_HOSTS-1:0]               o_h_rlast,
    output logic [NUM_HOSTS-1:0][ LEVEL_W-1:0] o_h_ruser,

    // memory ports, axi4 masters
    output logic [NUM_PORTS-1:0]               o_m_awvalid,
    input  logic [NUM_PORTS-1:0]               i_m_awready,
    output logic [NUM_PORTS-1:0][MEM_ID_W-1:0] o_m_awid,
    output logic [NUM_PORTS-1:0][  DEV_AW-1:0] o_m_awaddr,
    output logic [NUM_PORTS-1:0][         7:0] o_m_awlen,
    output logic [NUM_PORTS-1:0][         2:0] o_m_awsize,
    output logic [NUM_PORTS-1:0][         1:0] o_m_awburst,
    output logic [NUM_PORTS-1:0]               o_m_wvalid,
    input  logic [NUM_PORTS-1:0]               i_m_wready,
    output logic [NUM_PORTS-1:0][  DATA_W-1:0] o_m_wdata,
    output logic [NUM_PORTS-1:0][  STRB_W-1:0] o_m_wstrb,
    output logic [NUM_PORTS-1:0]               o_m_wlast,
    input  logic [NUM_PORTS-1:0]               i_m_bvalid,
    output logic [NUM_PORTS-1:0]               o_m_bready,
    input  logic [NUM_PORTS-1:0][MEM_ID_W-1:0] i_m_bid,
    input  logic [NUM_PORTS-1:0][         1:0] i_m_bresp,
    output logic [NUM_PORTS-1:0]               o_m_arvalid,
    input  logic [NUM_PORTS-1:0]               i_m_arready,
    output logic [NUM_PORTS-1:0][MEM_ID_W-1:0] o_m_arid,
    output logic [NUM_PORTS-1:0][  DEV_AW-1:0] o_m_araddr,
    output logic [NUM_PORTS-1:0][         7:0] o_m_arlen,
    output logic [NUM_PORTS-1:0][         2:0] o_m_arsize,
    output logic [NUM_PORTS-1:0][         1:0] o_m_arburst,
    input  logic [NUM_PORTS-1:0]               i_m_rvalid,
    output logic [NUM_PORTS-1:0]               o_m_rready,
    input  logic [NUM_PORTS-1:0][MEM_ID_W-1:0] i_m_rid,
    input  logic [NUM_PORTS-1:0][  DATA_W-1:0] i_m_rdata,
    input  logic [NUM_PORTS-1:0][         1:0] i_m_rresp,
    input  logic [NUM_PORTS-1:0]               i_m_rlast,
    input  logic [NUM_PORTS-1:0]               i_m_ruser,

    // management, apb slave
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [APB_AW-1:0] i_paddr,
    input  logic [APB_DW-1:0] i_pwdata,
    output logic [APB_DW-1:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,
    output logic              o_irq
);

  localparam int LOG_SOURCES = NUM_HOSTS + 2 * NUM_PORTS;

  // configuration
  logic        [  EXT_LOG_W-1:0]                               ext_log;
  chan_cfg_t                                                   chan;
  win_cfg_t    [  NUM_HOSTS-1:0][  WINDOWS-1:0]                win;
  qos_cfg_t    [  NUM_HOSTS-1:0]                               qos;
  logic        [  NUM_HOSTS-1:0][ WEIGHT_W-1:0]                ret_weight;
  level_cfg_t                                                  levels;
  logic        [    SHARE_W-1:0]                               zero_share;
  logic        [  NUM_HOSTS-1:0]                               stop;
  logic        [  NUM_HOSTS-1:0]                               restart;

  // extent map
  logic                                                        init_done;
  logic        [  NUM_HOSTS-1:0]                               epoch;
  logic        [  NUM_HOSTS-1:0]                               lk_valid;
  logic        [  NUM_HOSTS-1:0][     LX_W-1:0]                lk_lx;
  logic        [  NUM_HOSTS-1:0]                               lk_ready;
  fmap_entry_t [  NUM_HOSTS-1:0]                               lk_entry;
  logic        [  NUM_HOSTS-1:0]                               lk_epoch;
  logic                                                        upd_valid;
  logic                                                        upd_write;
  logic                                                        upd_flip;
  logic        [     HOST_W-1:0]                               upd_host;
  logic        [       LX_W-1:0]                               upd_lx;
  fmap_entry_t                                                 upd_entry;
  fmap_entry_t                                                 upd_rdata;
  logic                                                        own_valid;
  logic                                                        own_write;
  logic        [       DX_W-1:0]                               own_dx;
  own_entry_t                                                  own_wdata;
  own_entry_t                                                  own_rdata;

  // host side
  logic        [  NUM_HOSTS-1:0]                               charge_valid;
  logic        [  NUM_HOSTS-1:0][  LINES_W-1:0]                charge_lines;
  logic        [  NUM_HOSTS-1:0]                               bucket_neg;
  logic        [  NUM_HOSTS-1:0][          1:0]                host_pend_busy;
  logic        [  NUM_HOSTS-1:0][NUM_PORTS-1:0]                head_valid;
  piece_t      [  NUM_HOSTS-1:0][NUM_PORTS-1:0]                head;
  logic        [  NUM_HOSTS-1:0][NUM_PORTS-1:0]                adm_valid;
  logic        [  NUM_HOSTS-1:0][NUM_PORTS-1:0]                adm_last;
  logic        [  NUM_HOSTS-1:0][NUM_PORTS-1:0][ QLINES_W-1:0] queued_lines;
  logic        [  NUM_HOSTS-1:0]                               host_ret_valid;
  ret_line_t   [  NUM_HOSTS-1:0]                               host_ret;
  logic        [  NUM_HOSTS-1:0][NUM_PORTS-1:0]                host_wack_valid;
  logic        [  NUM_HOSTS-1:0]                               host_pull_valid;
  logic        [  NUM_HOSTS-1:0][   SLOT_W-1:0]                host_pull_slot;
  wline_t      [  NUM_HOSTS-1:0]                               host_pull_data;

  // memory side
  logic        [  NUM_PORTS-1:0]                               alloc_valid;
  line_req_t   [  NUM_PORTS-1:0]                               alloc;
  logic        [  NUM_PORTS-1:0][TRK_CNT_W-1:0]                trk_free;
  logic        [  NUM_PORTS-1:0][NUM_HOSTS-1:0][TRK_CNT_W-1:0] trk_occ;
  logic        [  NUM_PORTS-1:0][NUM_HOSTS-1:0][          1:0] trk_busy;
  logic        [  NUM_PORTS-1:0][NUM_HOSTS-1:0]                ret_req;
  logic        [  NUM_PORTS-1:0][NUM_HOSTS-1:0]                ret_single;
  logic        [  NUM_PORTS-1:0]                               ret_fill_valid;
  logic        [  NUM_PORTS-1:0][   HOST_W-1:0]                ret_fill_host;
  logic        [  NUM_PORTS-1:0]                               ret_gnt_valid;
  logic        [  NUM_PORTS-1:0][   HOST_W-1:0]                ret_gnt_host;
  logic        [  NUM_PORTS-1:0][NUM_HOSTS-1:0]                ret_gnt_onehot;
  logic        [  NUM_PORTS-1:0]                               ret_valid;
  logic        [  NUM_PORTS-1:0][   HOST_W-1:0]                ret_host;
  ret_line_t   [  NUM_PORTS-1:0]                               ret;
  logic        [  NUM_PORTS-1:0]                               wack_valid;
  wack_t       [  NUM_PORTS-1:0]                               wack;
  logic        [  NUM_PORTS-1:0]                               pull_valid;
  logic        [  NUM_PORTS-1:0][   HOST_W-1:0]                pull_host;
  logic        [  NUM_PORTS-1:0][   SLOT_W-1:0]                pull_slot;
  logic        [  NUM_PORTS-1:0]                               pull_next_valid;
  logic        [  NUM_PORTS-1:0][   HOST_W-1:0]                pull_next_host;
  logic        [  NUM_PORTS-1:0][   SLOT_W-1:0]                pull_next_slot;
  logic        [  NUM_PORTS-1:0]                               pull_ready;
  logic        [  NUM_PORTS-1:0]                               pull_data_valid;
  wline_t      [  NUM_PORTS-1:0]                               pull_data;
  logic        [  NUM_PORTS-1:0]                               zero_done;
  logic        [  NUM_PORTS-1:0]                               zero_error;

  // maintenance
  logic                                                        op_valid;
  mop_t                                                        op;
  logic                                                        op_ready;
  logic                                                        done_valid;
  mop_done_t                                                   done;
  logic                                                        done_ready;
  logic        [  NUM_HOSTS-1:0]                               host_pending;
  logic        [  MOP_QUEUE-1:0]                               pend_valid;
  logic        [  MOP_QUEUE-1:0][     DX_W-1:0]                pend_dx;
  logic        [  NUM_HOSTS-1:0]                               fence_pending;
  logic        [  NUM_PORTS-1:0]                               zero_valid;
  logic        [  NUM_PORTS-1:0][  LINE_AW-1:0]                zero_line;
  logic        [  NUM_PORTS-1:0]                               zero_grant;
  logic                                                        zero_active;
  logic        [     HOST_W-1:0]                               zero_host;

  // error log sources: hosts first, then two per memory port
  logic        [LOG_SOURCES-1:0]                               log_valid;
  log_evt_t    [LOG_SOURCES-1:0]                               log_evt;

  // host ports
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wack
      assign host_wack_valid[h][p] = wack_valid[p] && (wack[p].host == HOST_W'(h));
    end

    clm_host_port #(
        .NUM_PORTS   (NUM_PORTS),
        .DEV_AW      (DEV_AW),
        .FMAP_ENTRIES(FMAP_ENTRIES),
        .HOST_INDEX  (HOST_W'(h))
    ) u_host_port (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_awvalid     (i_h_awvalid[h]),
        .o_awready     (o_h_awready[h]),
        .i_awid        (i_h_awid[h]),
        .i_awaddr      (i_h_awaddr[h]),
        .i_awlen       (i_h_awlen[h]),
        .i_awsize      (i_h_awsize[h]),
        .i_awburst     (i_h_awburst[h]),
        .i_awlock      (i_h_awlock[h]),
        .i_wvalid      (i_h_wvalid[h]),
        .o_wready      (o_h_wready[h]),
        .i_wdata       (i_h_wdata[h]),
        .i_wstrb       (i_h_wstrb[h]),
        .i_wlast       (i_h_wlast[h]),
        .o_bvalid      (o_h_bvalid[h]),
        .i_bready      (i_h_bready[h]),
        .o_bid         (o_h_bid[h]),
        .o_bresp       (o_h_bresp[h]),
        .o_buser       (o_h_buser[h]),
        .i_arvalid     (i_h_arvalid[h]),
        .o_arready     (o_h_arready[h]),
        .i_arid        (i_h_arid[h]),
        .i_araddr      (i_h_araddr[h]),
        .i_arlen       (i_h_arlen[h]),
        .i_arsize      (i_h_arsize[h]),
        .i_arburst     (i_h_arburst[h]),
        .i_arlock      (i_h_arlock[h]),
        .o_rvalid      (o_h_rvalid[h]),
        .i_rready      (i_h_rready[h]),
        .o_rid         (o_h_rid[h]),
        .o_rdata       (o_h_rdata[h]),
        .o_rresp       (o_h_rresp[h]),
        .o_rlast       (o_h_rlast[h]),
        .o_ruser       (o_h_ruser[h]),
        .i_init_done   (init_done),
        .i_win         (win[h]),
        .i_ext_log     (ext_log),
        .i_chan        (chan),
        .i_stop        (stop[h]),
        .i_restart     (restart[h]),
        .o_charge_valid(charge_valid[h]),
        .o_charge_lines(charge_lines[h]),
        .i_bucket_neg  (bucket_neg[h]),
        .o_lk_valid    (lk_valid[h]),
        .o_lk_lx       (lk_lx[h]),
        .i_lk_ready    (lk_ready[h]),
        .i_lk_entry    (lk_entry[h]),
        .i_lk_epoch    (lk_epoch[h]),
        .o_pend_busy   (host_pend_busy[h]),
        .o_head_valid  (head_valid[h]),
        .o_head        (head[h]),
        .i_adm_valid   (adm_valid[h]),
        .i_adm_last    (adm_last[h]),
        .o_queued_lines(queued_lines[h]),
        .i_ret_valid   (host_ret_valid[h]),
        .i_ret         (host_ret[h]),
        .i_wack_valid  (host_wack_valid[h]),
        .i_wack        (wack),
        .i_pull_valid  (host_pull_valid[h]),
        .i_pull_slot   (host_pull_slot[h]),
        .o_pull_data   (host_pull_data[h]),
        .o_log_valid   (log_valid[h]),
        .o_log_evt     (log_evt[h])
    );
  end

  // extent map
  clm_extent_map #(
      .NUM_HOSTS   (NUM_HOSTS),
      .FMAP_ENTRIES(FMAP_ENTRIES),
      .OWN_ENTRIES (OWN_ENTRIES)
  ) u_extent_map (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_lk_valid (lk_valid),
      .i_lk_lx    (lk_lx),
      .o_lk_ready (lk_ready),
      .o_lk_entry (lk_entry),
      .o_lk_epoch (lk_epoch),
      .i_upd_valid(upd_valid),
      .i_upd_write(upd_write),
      .i_upd_flip (upd_flip),
      .i_upd_host (upd_host),
      .i_upd_lx   (upd_lx),
      .i_upd_entry(upd_entry),
      .o_upd_rdata(upd_rdata),
      .i_own_valid(own_valid),
      .i_own_write(own_write),
      .i_own_dx   (own_dx),
      .i_own_wdata(own_wdata),
      .o_own_rdata(own_rdata),
      .o_epoch    (epoch),
      .o_init_done(init_done)
  );

  // qos and port arbiters
  clm_qos #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_PORTS(NUM_PORTS)
  ) u_qos (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_qos          (qos),
      .i_levels       (levels),
      .i_zero_share   (zero_share),
      .i_stop         (stop),
      .i_charge_valid (charge_valid),
      .i_charge_lines (charge_lines),
      .o_bucket_neg   (bucket_neg),
      .i_head_valid   (head_valid),
      .i_head         (head),
      .o_adm_valid    (adm_valid),
      .o_adm_last     (adm_last),
      .i_queued_lines (queued_lines),
      .i_trk_free     (trk_free),
      .i_trk_occ      (trk_occ),
      .o_alloc_valid  (alloc_valid),
      .o_alloc        (alloc),
      .i_zero_valid   (zero_valid),
      .i_zero_line    (zero_line),
      .o_zero_grant   (zero_grant),
      .i_zero_active  (zero_active),
      .i_zero_host    (zero_host),
      .i_epoch        (epoch),
      .i_fence_pending(fence_pending),
      // the level reaches the hosts with each admitted line, so the port copy is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .o_level        ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // memory ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    clm_mem_port #(
        .NUM_HOSTS (NUM_HOSTS),
        .DEV_AW    (DEV_AW),
        .PORT_INDEX(PORT_W'(p))
    ) u_mem_port (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_alloc_valid    (alloc_valid[p]),
        .i_alloc          (alloc[p]),
        .o_free           (trk_free[p]),
        .o_occ            (trk_occ[p]),
        .o_busy           (trk_busy[p]),
        .o_awvalid        (o_m_awvalid[p]),
        .i_awready        (i_m_awready[p]),
        .o_awid           (o_m_awid[p]),
        .o_awaddr         (o_m_awaddr[p]),
        .o_awlen          (o_m_awlen[p]),
        .o_awsize         (o_m_awsize[p]),
        .o_awburst        (o_m_awburst[p]),
        .o_wvalid         (o_m_wvalid[p]),
        .i_wready         (i_m_wready[p]),
        .o_wdata          (o_m_wdata[p]),
        .o_wstrb          (o_m_wstrb[p]),
        .o_wlast          (o_m_wlast[p]),
        .i_bvalid         (i_m_bvalid[p]),
        .o_bready         (o_m_bready[p]),
        .i_bid            (i_m_bid[p]),
        .i_bresp          (i_m_bresp[p]),
        .o_arvalid        (o_m_arvalid[p]),
        .i_arready        (i_m_arready[p]),
        .o_arid           (o_m_arid[p]),
        .o_araddr         (o_m_araddr[p]),
        .o_arlen          (o_m_arlen[p]),
        .o_arsize         (o_m_arsize[p]),
        .o_arburst        (o_m_arburst[p]),
        .i_rvalid         (i_m_rvalid[p]),
        .o_rready         (o_m_rready[p]),
        .i_rid            (i_m_rid[p]),
        .i_rdata          (i_m_rdata[p]),
        .i_rresp          (i_m_rresp[p]),
        .i_rlast          (i_m_rlast[p]),
        .i_ruser          (i_m_ruser[p]),
        .o_ret_req        (ret_req[p]),
        .o_ret_single     (ret_single[p]),
        .o_ret_fill_valid (ret_fill_valid[p]),
        .o_ret_fill_host  (ret_fill_host[p]),
        .i_ret_gnt_valid  (ret_gnt_valid[p]),
        .i_ret_gnt_host   (ret_gnt_host[p]),
        .i_ret_gnt_onehot (ret_gnt_onehot[p]),
        .o_ret_valid      (ret_valid[p]),
        .o_ret_host       (ret_host[p]),
        .o_ret            (ret[p]),
        .o_wack_valid     (wack_valid[p]),
        .o_wack           (wack[p]),
        .o_pull_valid     (pull_valid[p]),
        .o_pull_host      (pull_host[p]),
        .o_pull_slot      (pull_slot[p]),
        .o_pull_next_valid(pull_next_valid[p]),
        .o_pull_next_host (pull_next_host[p]),
        .o_pull_next_slot (pull_next_slot[p]),
        .i_pull_ready     (pull_ready[p]),
        .i_pull_data_valid(pull_data_valid[p]),
        .i_pull_data      (pull_data[p]),
        .o_zero_done      (zero_done[p]),
        .o_zero_error     (zero_error[p]),
        .o_log_valid      (log_valid[NUM_HOSTS+2*p+:2]),
        .o_log_evt        (log_evt[NUM_HOSTS+2*p+:2])
    );
  end

  // return crossbar
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) ret_weight[h] = qos[h].weight;
  end

  clm_ret_xbar #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_PORTS(NUM_PORTS)
  ) u_ret_xbar (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_weight    (ret_weight),
      .i_req       (ret_req),
      .i_req_single(ret_single),
      .i_fill_valid(ret_fill_valid),
      .i_fill_host (ret_fill_host),
      .o_gnt_valid (ret_gnt_valid),
      .o_gnt_host  (ret_gnt_host),
      .o_gnt_onehot(ret_gnt_onehot),
      .i_ret_valid (ret_valid),
      .i_ret_host  (ret_host),
      .i_ret       (ret),
      .o_host_valid(host_ret_valid),
      .o_host_ret  (host_ret)
  );

  // write-data pull
  clm_pull_net #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_PORTS(NUM_PORTS)
  ) u_pull_net (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pull_valid     (pull_valid),
      .i_pull_host      (pull_host),
      .i_pull_slot      (pull_slot),
      .i_pull_next_valid(pull_next_valid),
      .i_pull_next_host (pull_next_host),
      .i_pull_next_slot (pull_next_slot),
      .o_pull_ready     (pull_ready),
      .o_host_pull_valid(host_pull_valid),
      .o_host_pull_slot (host_pull_slot),
      .i_host_pull_data (host_pull_data),
      .o_data_valid     (pull_data_valid),
      .o_data           (pull_data)
  );

  // maintenance engine
  clm_maint #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_PORTS(NUM_PORTS),
      .DEV_AW   (DEV_AW)
  ) u_maint (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ext_log       (ext_log),
      .i_chan          (chan),
      .i_op_valid      (op_valid),
      .i_op            (op),
      .o_op_ready      (op_ready),
      .o_done_valid    (done_valid),
      .o_done          (done),
      .i_done_ready    (done_ready),
      .o_host_pending  (host_pending),
      .o_pend_valid    (pend_valid),
      .o_pend_dx       (pend_dx),
      .i_host_pend_busy(host_pend_busy),
      .i_trk_busy      (trk_busy),
      .o_fence_pending (fence_pending),
      .o_zero_valid    (zero_valid),
      .o_zero_line     (zero_line),
      .i_zero_grant    (zero_grant),
      .i_zero_done     (zero_done),
      .i_zero_error    (zero_error),
      .o_zero_active   (zero_active),
      .o_zero_host     (zero_host)
  );

  // management
  clm_mgmt #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_PORTS   (NUM_PORTS),
      .DEV_AW      (DEV_AW),
      .FMAP_ENTRIES(FMAP_ENTRIES),
      .OWN_ENTRIES (OWN_ENTRIES)
  ) u_mgmt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_irq         (o_irq),
      .o_ext_log     (ext_log),
      .o_chan        (chan),
      .o_win         (win),
      .o_qos         (qos),
      .o_levels      (levels),
      .o_zero_share  (zero_share),
      .o_stop        (stop),
      .o_restart     (restart),
      .i_init_done   (init_done),
      .i_epoch       (epoch),
      .o_upd_valid   (upd_valid),
      .o_upd_write   (upd_write),
      .o_upd_flip    (upd_flip),
      .o_upd_host    (upd_host),
      .o_upd_lx      (upd_lx),
      .o_upd_entry   (upd_entry),
      .i_upd_rdata   (upd_rdata),
      .o_own_valid   (own_valid),
      .o_own_write   (own_write),
      .o_own_dx      (own_dx),
      .o_own_wdata   (own_wdata),
      .i_own_rdata   (own_rdata),
      .o_op_valid    (op_valid),
      .o_op          (op),
      .i_op_ready    (op_ready),
      .i_done_valid  (done_valid),
      .i_done        (done),
      .o_done_ready  (done_ready),
      .i_host_pending(host_pending),
      .i_pend_valid  (pend_valid),
      .i_pend_dx     (pend_dx),
      .i_log_valid   (log_valid),
      .i_log_evt     (log_evt)
  );

`ifndef SYNTHESIS
  // host r and b held until taken; host-down withdraws them at once, so a stopped host is exempt
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_check
    a_r_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || stop[h])
                     o_h_rvalid[h] && !i_h_rready[h] |=> o_h_rvalid[h] && $stable(
        {o_h_rid[h], o_h_rdata[h], o_h_rresp[h], o_h_rlast[h], o_h_ruser[h]}
    ))
    else $error("clm_pmc: host %0d r dropped or changed before rready", h);
    a_b_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || stop[h])
                     o_h_bvalid[h] && !i_h_bready[h] |=> o_h_bvalid[h] && $stable(
        {o_h_bid[h], o_h_bresp[h], o_h_buser[h]}
    ))
    else $error("clm_pmc: host %0d b dropped or changed before bready", h);
  end

  // the engine takes every operation in the cycle it is offered, a host-down without a ready
  a_op_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   op_valid && (op.kind != MOP_HOST_DOWN) |-> op_ready)
  else $error("clm_pmc: management operation held at the maintenance engine");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    // ids on the dram, set at ar or aw and cleared at r or b; a stray response only clears a
    // bit that is already clear, so it cannot fire the id checks
    logic [TRK_ENTRIES-1:0] rd_out_r;
    logic [TRK_ENTRIES-1:0] wr_out_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_out_r <= '0;
        wr_out_r <= '0;
      end else begin
        if (i_m_rvalid[p] && o_m_rready[p]) rd_out_r[i_m_rid[p]] <= 1'b0;
        if (o_m_arvalid[p] && i_m_arready[p]) rd_out_r[o_m_arid[p]] <= 1'b1;
        if (i_m_bvalid[p] && o_m_bready[p]) wr_out_r[i_m_bid[p]] <= 1'b0;
        if (o_m_awvalid[p] && i_m_awready[p]) wr_out_r[o_m_awid[p]] <= 1'b1;
      end
    end

    // memory ar, aw and w held until taken
    a_ar_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_m_arvalid[p] && !i_m_arready[p] |=> o_m_arvalid[p] && $stable(
        {o_m_arid[p], o_m_araddr[p], o_m_arlen[p], o_m_arsize[p], o_m_arburst[p]}
    ))
    else $error("clm_pmc: port %0d ar dropped or changed before arready", p);
    a_aw_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_m_awvalid[p] && !i_m_awready[p] |=> o_m_awvalid[p] && $stable(
        {o_m_awid[p], o_m_awaddr[p], o_m_awlen[p], o_m_awsize[p], o_m_awburst[p]}
    ))
    else $error("clm_pmc: port %0d aw dropped or changed before awready", p);
    a_w_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_m_wvalid[p] && !i_m_wready[p] |=> o_m_wvalid[p] && $stable(
        {o_m_wdata[p], o_m_wstrb[p], o_m_wlast[p]}
    ))
    else $error("clm_pmc: port %0d w dropped or changed before wready", p);

    // one transfer per id at a time
    a_ar_id_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_m_arvalid[p] && i_m_arready[p] |->
                     !rd_out_r[o_m_arid[p]] && !wr_out_r[o_m_arid[p]])
    else $error("clm_pmc: port %0d ar on id %0d, which is outstanding", p, o_m_arid[p]);
    a_aw_id_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_m_awvalid[p] && i_m_awready[p] |->
                     !rd_out_r[o_m_awid[p]] && !wr_out_r[o_m_awid[p]])
    else $error("clm_pmc: port %0d aw on id %0d, which is outstanding", p, o_m_awid[p]);
  end
`endif

endmodule
