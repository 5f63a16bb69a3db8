module clm_host_port
  import clm_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int DEV_AW = 42,
    parameter int FMAP_ENTRIES = 2048,
    parameter logic [HOST_W-1:0] HOST_INDEX = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // axi4 slave
    input  logic                i_awvalid,
    output logic                o_awready,
    input  logic [AXI_ID_W-1:0] i_awid,
    input  logic [ HADDR_W-1:0] i_awaddr,
    input  logic [         7:0] i_awlen,
    input  logic [         2:0] i_awsize,
    input  logic [         1:0] i_awburst,
    input  logic                i_awlock,
    input  logic                i_wvalid,
    output logic                o_wready,
    input  logic [  DATA_W-1:0] i_wdata,
    input  logic [  STRB_W-1:0] i_wstrb,
    input  logic                i_wlast,
    output logic                o_bvalid,
    input  logic                i_bready,
    output logic [AXI_ID_W-1:0] o_bid,
    output logic [         1:0] o_bresp,
    output logic [ LEVEL_W-1:0] o_buser,
    input  logic                i_arvalid,
    output logic                o_arready,
    input  logic [AXI_ID_W-1:0] i_arid,
    input  logic [ HADDR_W-1:0] i_araddr,
    input  logic [         7:0] i_arlen,
    input  logic [         2:0] i_arsize,
    input  logic [         1:0] i_arburst,
    input  logic                i_arlock,
    output logic                o_rvalid,
    input  logic                i_rready,
    output logic [AXI_ID_W-1:0] o_rid,
    output logic [  DATA_W-1:0] o_rdata,
    output logic [         1:0] o_rresp,
    output logic                o_rlast,
    output logic [ LEVEL_W-1:0] o_ruser,

    // configuration
    input logic                      i_init_done,
    input win_cfg_t  [  WINDOWS-1:0] i_win,
    input logic      [EXT_LOG_W-1:0] i_ext_log,
    input chan_cfg_t                 i_chan,
    input logic                      i_stop,
    input logic                      i_restart,

    // token bucket
    output logic               o_charge_valid,
    output logic [LINES_W-1:0] o_charge_lines,
    input  logic               i_bucket_neg,

    // forward map lookup
    output logic                   o_lk_valid,
    output logic        [LX_W-1:0] o_lk_lx,
    input  logic                   i_lk_ready,
    input  fmap_entry_t            i_lk_entry,
    input  logic                   i_lk_epoch,

    // fence counts
    output logic [1:0] o_pend_busy,

    // ingress queue heads
    output logic   [NUM_PORTS-1:0]               o_head_valid,
    output piece_t [NUM_PORTS-1:0]               o_head,
    input  logic   [NUM_PORTS-1:0]               i_adm_valid,
    input  logic   [NUM_PORTS-1:0]               i_adm_last,
    output logic   [NUM_PORTS-1:0][QLINES_W-1:0] o_queued_lines,

    // read return
    input logic      i_ret_valid,
    input ret_line_t i_ret,

    // write accepted by memory
    input logic  [NUM_PORTS-1:0] i_wack_valid,
    input wack_t [NUM_PORTS-1:0] i_wack,

    // write-data pull
    input  logic                i_pull_valid,
    input  logic   [SLOT_W-1:0] i_pull_slot,
    output wline_t              o_pull_data,

    // error log
    output logic     o_log_valid,
    output log_evt_t o_log_evt
);


  localparam int PAGE_LOG = 12;
  localparam int DEV_LINE_W = DEV_AW - LINE_OFF_W;

  typedef struct packed {
    logic [HADDR_W-1:0]  addr;
    logic [AXI_ID_W-1:0] id;
    logic [LINES_W-1:0]  lines;
    logic [SLOT_W-1:0]   slot;
    logic                burst_error;
  } info_t;

  localparam int INFO_W = $bits(info_t);

  // a restart clears the control state as a reset does
  logic rst_n;

  assign rst_n = i_rst_n && !i_restart;

  // exclusive accesses are answered as normal accesses
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lock;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_lock = i_awlock || i_arlock;

  // cycles 0 and 1: input registers and allocation
  logic                accept_valid;
  logic                accept_write;
  logic [   TAG_W-1:0] accept_tag;
  logic [  SLOT_W-1:0] accept_slot;
  logic [ LINES_W-1:0] accept_lines;
  logic                accept_burst_error;
  logic [AXI_ID_W-1:0] accept_id;
  logic [ HADDR_W-1:0] accept_addr;
  logic [         7:0] accept_len;
  logic [         2:0] accept_size;
  logic [         1:0] accept_burst;
  logic                decode_ready;
  logic                read_tag_free_valid;
  logic [   TAG_W-1:0] read_tag_free;
  logic                write_tag_free_valid;
  logic [   TAG_W-1:0] write_tag_free;
  logic [   SLOTS-1:0] read_slot_free;
  logic [   SLOTS-1:0] write_slot_free;

  clm_host_req u_req (
      .i_clk                 (i_clk),
      .i_rst_n               (rst_n),
      .i_awvalid             (i_awvalid),
      .o_awready             (o_awready),
      .i_awid                (i_awid),
      .i_awaddr              (i_awaddr),
      .i_awlen               (i_awlen),
      .i_awsize              (i_awsize),
      .i_awburst             (i_awburst),
      .i_arvalid             (i_arvalid),
      .o_arready             (o_arready),
      .i_arid                (i_arid),
      .i_araddr              (i_araddr),
      .i_arlen               (i_arlen),
      .i_arsize              (i_arsize),
      .i_arburst             (i_arburst),
      .i_init_done           (i_init_done),
      .i_stop                (i_stop),
      .i_bucket_neg          (i_bucket_neg),
      .i_decode_ready        (decode_ready),
      .o_accept_valid        (accept_valid),
      .o_accept_write        (accept_write),
      .o_accept_tag          (accept_tag),
      .o_accept_slot         (accept_slot),
      .o_accept_lines        (accept_lines),
      .o_accept_burst_error  (accept_burst_error),
      .o_accept_id           (accept_id),
      .o_accept_addr         (accept_addr),
      .o_accept_len          (accept_len),
      .o_accept_size         (accept_size),
      .o_accept_burst        (accept_burst),
      .o_charge_valid        (o_charge_valid),
      .o_charge_lines        (o_charge_lines),
      .i_read_tag_free_valid (read_tag_free_valid),
      .i_read_tag_free       (read_tag_free),
      .i_write_tag_free_valid(write_tag_free_valid),
      .i_write_tag_free      (write_tag_free),
      .i_read_slot_free      (read_slot_free),
      .i_write_slot_free     (write_slot_free)
  );

  // cycles 1 to 3: window decode and interleave removal
  logic                      decode_valid;
  logic                      decode_write;
  logic     [     TAG_W-1:0] decode_tag;
  dec_err_e                  decode_err;
  logic     [   LINES_W-1:0] decode_lines;
  logic     [      LX_W-1:0] decode_lx;
  logic     [EXT_LINE_W-1:0] decode_ext_line;
  logic                      lookup_needed;
  logic                      stall;
  logic                      advance;

  clm_host_decode #(
      .FMAP_ENTRIES(FMAP_ENTRIES)
  ) u_decode (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_flush      (i_stop),
      .i_stall      (stall),
      .o_ready      (decode_ready),
      .i_valid      (accept_valid),
      .i_write      (accept_write),
      .i_tag        (accept_tag),
      .i_addr       (accept_addr),
      .i_len        (accept_len),
      .i_size       (accept_size),
      .i_burst      (accept_burst),
      .i_lines      (accept_lines),
      .i_burst_error(accept_burst_error),
      .i_win        (i_win),
      .i_ext_log    (i_ext_log),
      .o_valid      (decode_valid),
      .o_write      (decode_write),
      .o_tag        (decode_tag),
      .o_err        (decode_err),
      .o_lines      (decode_lines),
      .o_lx         (decode_lx),
      .o_ext_line   (decode_ext_line)
  );

  // request details kept by tag, read back at the lookup
  info_t accept_info;
  info_t info;

  assign accept_info = '{
          addr: accept_addr,
          id: accept_id,
          lines: accept_lines,
          slot: accept_slot,
          burst_error: accept_burst_error
      };

  clm_ram_1r1w #(
      .WIDTH(INFO_W),
      .DEPTH(2 * TAGS)
  ) u_info (
      .i_clk    (i_clk),
      .i_wr_en  (accept_valid),
      .i_wr_addr({accept_write, accept_tag}),
      .i_wr_data(accept_info),
      .i_rd_en  (decode_valid),
      .i_rd_addr({decode_write, decode_tag}),
      .o_rd_data(info)
  );

  // Cycle 4: lookup issue. The stop is kept out of the lookup valid, so that no path runs from
  // management through the port to the map. A read in the first cycle of a stop is dropped.
  assign lookup_needed = decode_valid && (decode_err == DERR_NONE);
  assign stall         = lookup_needed && !i_lk_ready;
  assign advance       = decode_valid && !stall && !i_stop;
  assign o_lk_valid    = lookup_needed;
  assign o_lk_lx       = decode_lx;

  logic                      s5_valid_r;
  logic                      s5_write_r;
  logic     [     TAG_W-1:0] s5_tag_r;
  dec_err_e                  s5_err_r;
  logic     [   LINES_W-1:0] s5_lines_r;
  logic     [EXT_LINE_W-1:0] s5_ext_line_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= advance;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s5_write_r    <= decode_write;
      s5_tag_r      <= decode_tag;
      s5_err_r      <= decode_err;
      s5_lines_r    <= decode_lines;
      s5_ext_line_r <= decode_ext_line;
    end
  end

  // cycle 5: permission check
  logic                       s5_lookup;
  logic                       map_fail;
  logic                       fail;
  logic      [           1:0] fail_resp;
  evt_type_e                  fail_kind;
  logic                       check_valid;
  logic                       pass;
  logic      [DEV_LINE_W-1:0] dev_line;

  always_comb begin
    s5_lookup = (s5_err_r == DERR_NONE);
    map_fail = !i_lk_entry.valid || (s5_write_r && !i_lk_entry.rw);
    fail = !s5_lookup || map_fail;
    fail_resp = (s5_err_r == DERR_DECODE) ? RESP_DECERR : RESP_SLVERR;
    fail_kind   = ((s5_err_r == DERR_DECODE) || (s5_err_r == DERR_BURST)) ? EVT_DECODE :
        EVT_ISOLATION;
    check_valid = s5_valid_r && !i_stop;
    pass = check_valid && !fail;
    dev_line    = (DEV_LINE_W'(i_lk_entry.dx) << (i_ext_log - EXT_LOG_W'(LINE_OFF_W))) |
        DEV_LINE_W'(s5_ext_line_r);
  end

  // ownership is management's business
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_owner;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_owner = i_lk_entry.owner;

  // one log event per failed request
  logic     log_valid_r;
  log_evt_t log_evt_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      log_valid_r <= 1'b0;
    end else begin
      log_valid_r <= check_valid && fail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_valid && fail) begin
      log_evt_r <= '{
          kind: fail_kind,
          host: HOST_INDEX,
          port: '0,
          id: info.id,
          addr: info.addr
      };
    end
  end

  assign o_log_valid = log_valid_r;
  assign o_log_evt   = log_evt_r;

  // cycle 6: device line, port select and split, link
  logic                  s6_valid_r;
  logic                  s6_write_r;
  logic [     TAG_W-1:0] s6_tag_r;
  logic [   LINES_W-1:0] s6_lines_r;
  logic [    SLOT_W-1:0] s6_slot_r;
  logic                  s6_epoch_r;
  logic [DEV_LINE_W-1:0] s6_dev_line_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= pass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pass) begin
      s6_write_r    <= s5_write_r;
      s6_tag_r      <= s5_tag_r;
      s6_lines_r    <= info.lines;
      s6_slot_r     <= info.slot;
      s6_epoch_r    <= i_lk_epoch;
      s6_dev_line_r <= dev_line;
    end
  end

  // The channel interleave is registered where it enters, so its input port starts no path
  // through the channel map. SET_CHANNEL succeeds only while no extent is owned, so no request
  // is past its permission check when the setting changes. The register takes the block reset
  // and not a restart, because a host restart leaves the configuration as it is.
  chan_cfg_t chan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_r <= chan_reset(NUM_PORTS);
    end else begin
      chan_r <= i_chan;
    end
  end

  logic               split;
  logic [ PORT_W-1:0] port0;
  logic [LINES_W-1:0] lines0;
  logic [LINE_AW-1:0] local0;
  logic [ PORT_W-1:0] port1;
  logic [LINES_W-1:0] lines1;
  logic [LINE_AW-1:0] local1;

  clm_chan_map #(
      .NUM_PORTS(NUM_PORTS),
      .DEV_AW   (DEV_AW)
  ) u_chan_map (
      .i_cfg     (chan_r),
      .i_dev_line(LINE_AW'(s6_dev_line_r)),
      .i_lines   (s6_lines_r),
      .o_split   (split),
      .o_port0   (port0),
      .o_lines0  (lines0),
      .o_local0  (local0),
      .o_port1   (port1),
      .o_lines1  (lines1),
      .o_local1  (local1)
  );

  // a write links once its data is in the buffer
  logic             write_done_valid;
  logic [TAG_W-1:0] write_done_tag;
  logic [ TAGS-1:0] write_done;
  logic             s6_link;

  assign s6_link = !s6_write_r || write_done[s6_tag_r] ||
      (write_done_valid && (write_done_tag == s6_tag_r));

  logic [1:0] partial_busy;

  clm_host_lists #(
      .NUM_PORTS(NUM_PORTS),
      .DEV_AW   (DEV_AW)
  ) u_lists (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_stop        (i_stop),
      .i_new_valid   (s6_valid_r),
      .i_new_link    (s6_link),
      .i_new_write   (s6_write_r),
      .i_new_tag     (s6_tag_r),
      .i_new_epoch   (s6_epoch_r),
      .i_new_slot    (s6_slot_r),
      .i_new_split   (split),
      .i_new_port0   (port0),
      .i_new_lines0  (lines0),
      .i_new_local0  (local0),
      .i_new_port1   (port1),
      .i_new_lines1  (lines1),
      .i_new_local1  (local1),
      .i_done_valid  (write_done_valid),
      .i_done_tag    (write_done_tag),
      .o_head_valid  (o_head_valid),
      .o_head        (o_head),
      .i_adm_valid   (i_adm_valid),
      .i_adm_last    (i_adm_last),
      .o_queued_lines(o_queued_lines),
      .o_partial_busy(partial_busy)
  );

  // fence counts, lines per epoch from the lookup until admission
  // An admission is registered as it arrives and taken off a count in the next cycle, so a
  // count is busy while it differs from the admissions still to be taken off.
  logic [NUM_PORTS-1:0] adm_r;
  logic [NUM_PORTS-1:0] adm_epoch_r;
  logic stop_r;
  logic [1:0][PEND_W-1:0] pend_r;
  logic [1:0][PEND_W-1:0] pend_nxt;
  logic [1:0][PEND_W-1:0] pend_admitted;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      adm_r  <= '0;
      stop_r <= 1'b0;
    end else begin
      adm_r  <= i_adm_valid;
      stop_r <= i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) adm_epoch_r[p] <= o_head[p].epoch;
  end

  always_comb begin
    pend_admitted = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (adm_r[p] && !stop_r) begin
        pend_admitted[adm_epoch_r[p]] = pend_admitted[adm_epoch_r[p]] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      pend_nxt[e] = pend_r[e] - pend_admitted[e] +
          ((pass && !i_stop && (i_lk_epoch == e[0])) ? PEND_W'(info.lines) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= pend_nxt;
    end
  end

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      o_pend_busy[e] = i_stop ? partial_busy[e] :
          ((pend_r[e] != pend_admitted[e]) || (s5_valid_r && s5_lookup && (i_lk_epoch == e[0])));
    end
  end

  // read side
  clm_host_rd u_rd (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_stop          (i_stop),
      .i_accept_valid  (accept_valid && !accept_write),
      .i_accept_tag    (accept_tag),
      .i_accept_id     (accept_id),
      .i_accept_addr   (accept_addr[PAGE_LOG-1:0]),
      .i_accept_len    (accept_len),
      .i_accept_size   (accept_size),
      .i_accept_burst  (accept_burst),
      .i_accept_slot   (accept_slot),
      .i_accept_lines  (accept_lines),
      .i_check_valid   (check_valid && !s5_write_r),
      .i_check_tag     (s5_tag_r),
      .i_check_fail    (fail),
      .i_check_resp    (fail_resp),
      .i_ret_valid     (i_ret_valid),
      .i_ret           (i_ret),
      .o_rvalid        (o_rvalid),
      .i_rready        (i_rready),
      .o_rid           (o_rid),
      .o_rdata         (o_rdata),
      .o_rresp         (o_rresp),
      .o_rlast         (o_rlast),
      .o_ruser         (o_ruser),
      .o_tag_free_valid(read_tag_free_valid),
      .o_tag_free      (read_tag_free),
      .o_slot_free     (read_slot_free)
  );

  // write side
  clm_host_wr #(
      .NUM_PORTS(NUM_PORTS)
  ) u_wr (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_stop              (i_stop),
      .i_accept_valid      (accept_valid && accept_write),
      .i_accept_tag        (accept_tag),
      .i_accept_id         (accept_id),
      .i_accept_addr       (accept_addr[PAGE_LOG-1:0]),
      .i_accept_len        (accept_len),
      .i_accept_size       (accept_size),
      .i_accept_burst      (accept_burst),
      .i_accept_slot       (accept_slot),
      .i_accept_lines      (accept_lines),
      .i_accept_burst_error(accept_burst_error),
      .i_wvalid            (i_wvalid),
      .o_wready            (o_wready),
      .i_wdata             (i_wdata),
      .i_wstrb             (i_wstrb),
      .i_wlast             (i_wlast),
      .o_bvalid            (o_bvalid),
      .i_bready            (i_bready),
      .o_bid               (o_bid),
      .o_bresp             (o_bresp),
      .o_buser             (o_buser),
      .i_check_valid       (check_valid && s5_write_r),
      .i_check_tag         (s5_tag_r),
      .i_check_fail        (fail),
      .i_check_resp        (fail_resp),
      .o_done_valid        (write_done_valid),
      .o_done_tag          (write_done_tag),
      .o_done              (write_done),
      .i_wack_valid        (i_wack_valid),
      .i_wack              (i_wack),
      .i_pull_valid        (i_pull_valid),
      .i_pull_slot         (i_pull_slot),
      .o_pull_data         (o_pull_data),
      .o_tag_free_valid    (write_tag_free_valid),
      .o_tag_free          (write_tag_free),
      .o_slot_free         (write_slot_free)
  );

`ifndef SYNTHESIS
  // a stop ends only through a restart
  logic restarted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_stop) begin
      restarted_r <= 1'b0;
    end else if (i_restart) begin
      restarted_r <= 1'b1;
    end
  end

  a_stop_ends_restarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop && !restarted_r && !i_restart |=> i_stop)
  else $error("clm_host_port: stop released without a restart");

  a_lines_match :
  assert property (@(posedge i_clk) disable iff (!rst_n) s5_valid_r |-> (s5_lines_r == info.lines))
  else $error("clm_host_port: line count differs between accept and decode");

  a_burst_error_match :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      s5_valid_r |-> (info.burst_error == (s5_err_r == DERR_BURST)))
  else $error("clm_host_port: burst check differs between accept and decode");

  a_split_lines :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      s6_valid_r |-> ((split ? (lines0 + lines1) : lines0) == s6_lines_r))
  else $error("clm_host_port: pieces do not add up to the request");

  a_pend_no_underflow :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (pend_admitted[0] <= pend_r[0]) && (pend_admitted[1] <= pend_r[1]))
  else $error("clm_host_port: admission of a line not counted");

  a_no_accept_stopped :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      i_stop |-> !o_arready && !o_awready && !o_wready && !o_rvalid && !o_bvalid);

  a_restart_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |-> i_stop)
  else $error("clm_host_port: restart while running");

  a_chan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((1 << chan_r.ports_log) <= NUM_PORTS) &&
      (32'(chan_r.gran_log) inside {[CGRAN_LOG_MIN : CGRAN_LOG_MAX]}))
  else $error("clm_host_port: channel interleave out of range");

  a_log_one_cycle :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_log_valid |-> o_log_evt.host == HOST_INDEX);
`endif

endmodule
