module clm_mem_port
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int DEV_AW = 42,
    parameter logic [PORT_W-1:0] PORT_INDEX = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // admission
    input  logic                                     i_alloc_valid,
    input  line_req_t                                i_alloc,
    output logic      [TRK_CNT_W-1:0]                o_free,
    output logic      [NUM_HOSTS-1:0][TRK_CNT_W-1:0] o_occ,
    output logic      [NUM_HOSTS-1:0][          1:0] o_busy,

    // axi4 master
    output logic                o_awvalid,
    input  logic                i_awready,
    output logic [MEM_ID_W-1:0] o_awid,
    output logic [  DEV_AW-1:0] o_awaddr,
    output logic [         7:0] o_awlen,
    output logic [         2:0] o_awsize,
    output logic [         1:0] o_awburst,
    output logic                o_wvalid,
    input  logic                i_wready,
    output logic [  DATA_W-1:0] o_wdata,
    output logic [  STRB_W-1:0] o_wstrb,
    output logic                o_wlast,
    input  logic                i_bvalid,
    output logic                o_bready,
    input  logic [MEM_ID_W-1:0] i_bid,
    input  logic [         1:0] i_bresp,
    output logic                o_arvalid,
    input  logic                i_arready,
    output logic [MEM_ID_W-1:0] o_arid,
    output logic [  DEV_AW-1:0] o_araddr,
    output logic [         7:0] o_arlen,
    output logic [         2:0] o_arsize,
    output logic [         1:0] o_arburst,
    input  logic                i_rvalid,
    output logic                o_rready,
    input  logic [MEM_ID_W-1:0] i_rid,
    input  logic [  DATA_W-1:0] i_rdata,
    input  logic [         1:0] i_rresp,
    input  logic                i_rlast,
    input  logic                i_ruser,

    // read return
    output logic      [NUM_HOSTS-1:0] o_ret_req,
    output logic      [NUM_HOSTS-1:0] o_ret_single,
    output logic                      o_ret_fill_valid,
    output logic      [   HOST_W-1:0] o_ret_fill_host,
    input  logic                      i_ret_gnt_valid,
    input  logic      [   HOST_W-1:0] i_ret_gnt_host,
    input  logic      [NUM_HOSTS-1:0] i_ret_gnt_onehot,
    output logic                      o_ret_valid,
    output logic      [   HOST_W-1:0] o_ret_host,
    output ret_line_t                 o_ret,

    // write accepted
    output logic  o_wack_valid,
    output wack_t o_wack,

    // write-data pull
    output logic                o_pull_valid,
    output logic   [HOST_W-1:0] o_pull_host,
    output logic   [SLOT_W-1:0] o_pull_slot,
    output logic                o_pull_next_valid,
    output logic   [HOST_W-1:0] o_pull_next_host,
    output logic   [SLOT_W-1:0] o_pull_next_slot,
    input  logic                i_pull_ready,
    input  logic                i_pull_data_valid,
    input  wline_t              i_pull_data,

    // zero-fill completions
    output logic o_zero_done,
    output logic o_zero_error,

    // error log
    output logic     [1:0] o_log_valid,
    output log_evt_t [1:0] o_log_evt
);

  localparam int ADDR_FULL_W = LINE_AW + LINE_OFF_W;
  localparam logic [2:0] AXI_SIZE_LINE = 3'(LINE_OFF_W);
  // line addresses are aligned, so the all-ones address marks a response without a line
  localparam logic [HADDR_W-1:0] STRAY_ADDR = '1;

  // tracker
  logic                        alloc_clear;
  logic      [  TRK_IDX_W-1:0] alloc_idx;
  logic                        alloc_issue_rd;
  logic                        alloc_issue_wr;
  logic                        rd_pick_valid;
  logic      [  TRK_IDX_W-1:0] rd_pick_idx;
  logic                        rd_take;
  logic                        wr_pick_valid;
  logic      [  TRK_IDX_W-1:0] wr_pick_idx;
  logic                        wr_take;
  logic                        ret_free_valid;
  logic      [  TRK_IDX_W-1:0] ret_free_idx;
  logic      [     HOST_W-1:0] ret_free_host;
  logic                        ret_free_epoch;
  line_req_t [TRK_ENTRIES-1:0] entry;

  // ar register
  logic                        ar_valid_r;
  logic      [  TRK_IDX_W-1:0] ar_idx_r;
  logic      [    LINE_AW-1:0] ar_line_r;
  logic                        ar_load;
  // the small build leaves the upper address bits zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [ADDR_FULL_W-1:0] ar_addr_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // lines outstanding at the dram
  logic      [TRK_ENTRIES-1:0] rd_out_r;
  logic      [TRK_ENTRIES-1:0] rd_out_nxt;
  logic      [TRK_ENTRIES-1:0] wr_out_r;
  logic      [TRK_ENTRIES-1:0] wr_out_nxt;
  logic                        wr_sent_valid;
  logic      [  TRK_IDX_W-1:0] wr_sent_idx;
  logic      [  TRK_IDX_W-1:0] wack_idx;
  logic                        resp_ready_r;
  logic                        r_seen;
  logic                        b_seen;
  logic                        r_take;
  logic                        b_take;
  logic                        r_stray;
  logic                        b_stray;

  // r and b, registered at the handshake
  logic                        r_valid_r;
  logic      [  TRK_IDX_W-1:0] r_idx_r;
  logic      [     HOST_W-1:0] r_host_r;
  logic                        r_error_r;
  logic                        r_poison_r;
  logic      [     DATA_W-1:0] r_data_r;
  logic                        b_valid_r;
  logic      [  TRK_IDX_W-1:0] b_idx_r;
  logic                        b_error_r;
  logic                        r_stray_r;
  logic                        b_stray_r;
  logic      [      TAG_W-1:0] r_tag;
  logic      [    LINE_AW-1:0] r_line;
  logic      [     HOST_W-1:0] b_host;
  logic      [      TAG_W-1:0] b_tag;
  logic      [    LINE_AW-1:0] b_line;
  logic                        b_maint;

  // completions and log
  logic                        zero_done_r;
  logic                        zero_error_r;
  logic      [            1:0] log_valid_r;
  log_evt_t  [            1:0] log_evt_r;

  clm_tracker #(
      .NUM_HOSTS(NUM_HOSTS)
  ) u_tracker (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc_valid   (i_alloc_valid),
      .i_alloc         (i_alloc),
      .o_alloc_idx     (alloc_idx),
      .o_alloc_clear   (alloc_clear),
      .i_alloc_issue   (alloc_issue_rd || alloc_issue_wr),
      .o_rd_pick_valid (rd_pick_valid),
      .o_rd_pick_idx   (rd_pick_idx),
      .i_rd_take       (rd_take),
      .o_wr_pick_valid (wr_pick_valid),
      .o_wr_pick_idx   (wr_pick_idx),
      .i_wr_take       (wr_take),
      .i_rd_done_valid (r_valid_r),
      .i_rd_done_idx   (r_idx_r),
      .i_wr_done_valid (b_valid_r),
      .i_wr_done_idx   (b_idx_r),
      .i_ret_free_valid(ret_free_valid),
      .i_ret_free_idx  (ret_free_idx),
      .i_ret_free_host (ret_free_host),
      .i_ret_free_epoch(ret_free_epoch),
      .o_entry         (entry),
      .o_free          (o_free),
      .o_occ           (o_occ),
      .o_busy          (o_busy)
  );

  // read issue, a new entry without a hazard goes straight to the ar register
  assign ar_load = !ar_valid_r || i_arready;
  assign rd_take = ar_load && rd_pick_valid;
  assign alloc_issue_rd = ar_load && !rd_pick_valid && i_alloc_valid && !i_alloc.write &&
      alloc_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= rd_pick_valid || alloc_issue_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      ar_idx_r  <= rd_pick_idx;
      ar_line_r <= entry[rd_pick_idx].line_addr;
    end else if (alloc_issue_rd) begin
      ar_idx_r  <= alloc_idx;
      ar_line_r <= i_alloc.line_addr;
    end
  end

  assign ar_addr_full = {ar_line_r, LINE_OFF_W'(0)};
  assign o_arvalid    = ar_valid_r;
  assign o_arid       = ar_idx_r;
  assign o_araddr     = ar_addr_full[DEV_AW-1:0];
  assign o_arlen      = '0;
  assign o_arsize     = AXI_SIZE_LINE;
  assign o_arburst    = AXI_BURST_INCR;

  // write issue
  clm_mem_port_wr #(
      .DEV_AW(DEV_AW)
  ) u_write (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pick_valid     (wr_pick_valid),
      .i_pick_idx       (wr_pick_idx),
      .i_pick_req       (entry[wr_pick_idx]),
      .o_take           (wr_take),
      .i_alloc_valid    (i_alloc_valid),
      .i_alloc_clear    (alloc_clear),
      .i_alloc_idx      (alloc_idx),
      .i_alloc          (i_alloc),
      .o_alloc_issue    (alloc_issue_wr),
      .o_pull_valid     (o_pull_valid),
      .o_pull_host      (o_pull_host),
      .o_pull_slot      (o_pull_slot),
      .o_pull_next_valid(o_pull_next_valid),
      .o_pull_next_host (o_pull_next_host),
      .o_pull_next_slot (o_pull_next_slot),
      .i_pull_ready     (i_pull_ready),
      .i_pull_data_valid(i_pull_data_valid),
      .i_pull_data      (i_pull_data),
      .o_awvalid        (o_awvalid),
      .i_awready        (i_awready),
      .o_awid           (o_awid),
      .o_awaddr         (o_awaddr),
      .o_wvalid         (o_wvalid),
      .i_wready         (i_wready),
      .o_wdata          (o_wdata),
      .o_wstrb          (o_wstrb),
      .o_sent_valid     (wr_sent_valid),
      .o_sent_idx       (wr_sent_idx),
      .o_wack_valid     (o_wack_valid),
      .o_wack           (o_wack),
      .o_wack_idx       (wack_idx)
  );

  assign o_awlen   = '0;
  assign o_awsize  = AXI_SIZE_LINE;
  assign o_awburst = AXI_BURST_INCR;
  assign o_wlast   = 1'b1;

  // every outstanding line owns a read buffer slot and a tracker entry, so r and b wait only
  // while the block is in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) resp_ready_r <= 1'b0;
    else resp_ready_r <= 1'b1;
  end

  assign o_rready = resp_ready_r;
  assign o_bready = resp_ready_r;
  assign r_seen   = i_rvalid && resp_ready_r;
  assign b_seen   = i_bvalid && resp_ready_r;

  // a response is taken only for a line of its kind outstanding at the dram, any other is
  // dropped and logged, because a controller that missed a reset of the block can send one
  assign r_take   = r_seen && rd_out_r[i_rid];
  assign b_take   = b_seen && wr_out_r[i_bid];
  assign r_stray  = r_seen && !rd_out_r[i_rid];
  assign b_stray  = b_seen && !wr_out_r[i_bid];

  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      rd_out_nxt[i] = (rd_out_r[i] && !(r_take && (i_rid == MEM_ID_W'(i)))) ||
          (o_arvalid && i_arready && (ar_idx_r == TRK_IDX_W'(i)));
      wr_out_nxt[i] = (wr_out_r[i] && !(b_take && (i_bid == MEM_ID_W'(i)))) ||
          (wr_sent_valid && (wr_sent_idx == TRK_IDX_W'(i)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_r  <= '0;
      wr_out_r  <= '0;
      r_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      r_stray_r <= 1'b0;
      b_stray_r <= 1'b0;
    end else begin
      rd_out_r  <= rd_out_nxt;
      wr_out_r  <= wr_out_nxt;
      r_valid_r <= r_take;
      b_valid_r <= b_take;
      r_stray_r <= r_stray;
      b_stray_r <= b_stray;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid) r_idx_r <= i_rid;
    if (i_bvalid) b_idx_r <= i_bid;
    if (r_take) begin
      r_host_r   <= entry[i_rid].host;
      r_error_r  <= i_ruser || (i_rresp != RESP_OKAY);
      r_poison_r <= i_ruser;
      r_data_r   <= i_rdata;
    end
    if (b_take) b_error_r <= (i_bresp != RESP_OKAY);
  end

  // read buffer and return, given only the entry fields it reads
  ret_entry_t [TRK_ENTRIES-1:0] ret_entry;

  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      ret_entry[i].host  = entry[i].host;
      ret_entry[i].epoch = entry[i].epoch;
      ret_entry[i].tag   = entry[i].tag;
      ret_entry[i].slot  = entry[i].slot;
      ret_entry[i].level = entry[i].level;
    end
  end

  clm_mem_port_ret #(
      .NUM_HOSTS(NUM_HOSTS)
  ) u_return (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fill_valid    (r_valid_r),
      .i_fill_idx      (r_idx_r),
      .i_fill_host     (r_host_r),
      .i_fill_error    (r_error_r),
      .i_fill_data     (r_data_r),
      .i_entry         (ret_entry),
      .o_free_valid    (ret_free_valid),
      .o_free_idx      (ret_free_idx),
      .o_free_host     (ret_free_host),
      .o_free_epoch    (ret_free_epoch),
      .o_ret_req       (o_ret_req),
      .o_ret_single    (o_ret_single),
      .i_ret_gnt_valid (i_ret_gnt_valid),
      .i_ret_gnt_host  (i_ret_gnt_host),
      .i_ret_gnt_onehot(i_ret_gnt_onehot),
      .o_ret_valid     (o_ret_valid),
      .o_ret_host      (o_ret_host),
      .o_ret           (o_ret)
  );

  // the filled line's host leaves from a register, as the return crossbar matches on it
  assign o_ret_fill_valid = r_valid_r;
  assign o_ret_fill_host = r_host_r;

  // zero-fill completion and error events
  assign r_tag = entry[r_idx_r].tag;
  assign r_line = entry[r_idx_r].line_addr;
  assign b_host = entry[b_idx_r].host;
  assign b_tag = entry[b_idx_r].tag;
  assign b_line = entry[b_idx_r].line_addr;
  assign b_maint = entry[b_idx_r].maint;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_done_r <= 1'b0;
      log_valid_r <= '0;
    end else begin
      zero_done_r    <= b_valid_r && b_maint;
      log_valid_r[0] <= (r_valid_r && r_error_r) || r_stray_r;
      log_valid_r[1] <= (b_valid_r && b_error_r) || b_stray_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) zero_error_r <= b_error_r;
    if (r_valid_r && r_error_r) begin
      log_evt_r[0].kind <= r_poison_r ? EVT_POISON : EVT_MEM_ERROR;
      log_evt_r[0].host <= r_host_r;
      log_evt_r[0].port <= PORT_INDEX;
      log_evt_r[0].id   <= AXI_ID_W'(r_tag);
      log_evt_r[0].addr <= HADDR_W'({r_line, LINE_OFF_W'(0)});
    end
    if (b_valid_r && b_error_r) begin
      log_evt_r[1].kind <= EVT_MEM_ERROR;
      log_evt_r[1].host <= b_host;
      log_evt_r[1].port <= PORT_INDEX;
      log_evt_r[1].id   <= AXI_ID_W'(b_tag);
      log_evt_r[1].addr <= HADDR_W'({b_line, LINE_OFF_W'(0)});
    end

    // response without a line
    if (r_stray_r) begin
      log_evt_r[0].kind <= EVT_MEM_ERROR;
      log_evt_r[0].host <= '0;
      log_evt_r[0].port <= PORT_INDEX;
      log_evt_r[0].id   <= AXI_ID_W'(r_idx_r);
      log_evt_r[0].addr <= STRAY_ADDR;
    end
    if (b_stray_r) begin
      log_evt_r[1].kind <= EVT_MEM_ERROR;
      log_evt_r[1].host <= '0;
      log_evt_r[1].port <= PORT_INDEX;
      log_evt_r[1].id   <= AXI_ID_W'(b_idx_r);
      log_evt_r[1].addr <= STRAY_ADDR;
    end
  end

  assign o_zero_done  = zero_done_r;
  assign o_zero_error = zero_error_r;
  assign o_log_valid  = log_valid_r;
  assign o_log_evt    = log_evt_r;

`ifndef SYNTHESIS
  // write-accepted notices sent, per entry
  logic [TRK_ENTRIES-1:0] check_notice_r;

  // ready lines of the next cycle as the return crossbar foresees them
  logic [  NUM_HOSTS-1:0] check_ret_req_nxt;
  logic [  NUM_HOSTS-1:0] check_ret_req_nxt_r;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      check_ret_req_nxt[h] = (o_ret_fill_valid && (o_ret_fill_host == HOST_W'(h))) ||
          (o_ret_req[h] && !(i_ret_gnt_valid && (i_ret_gnt_host == HOST_W'(h)) && o_ret_single[h]));
    end
  end

  always_ff @(posedge i_clk) check_ret_req_nxt_r <= check_ret_req_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_notice_r <= '0;
    end else begin
      if (i_alloc_valid) check_notice_r[alloc_idx] <= 1'b0;
      if (o_wack_valid) check_notice_r[wack_idx] <= 1'b1;
    end
  end

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_arid
  ) && $stable(
      o_araddr
  ));
  a_r_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> i_rlast)
  else $error("clm_mem_port: r beat without rlast");
  a_r_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> (32'(i_rid) < TRK_ENTRIES));
  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> (32'(i_bid) < TRK_ENTRIES));
  a_alloc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_alloc_valid |-> (64'(i_alloc.line_addr) >> (DEV_AW - LINE_OFF_W)) == '0)
  else $error("clm_mem_port: line address beyond the device address width");
  a_issue_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(alloc_issue_rd && alloc_issue_wr));
  a_r_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> !entry[r_idx_r].write)
  else $error("clm_mem_port: r for a write entry");
  a_b_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> entry[b_idx_r].write)
  else $error("clm_mem_port: b for a read entry");
  a_ret_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ret_free_valid |-> !entry[ret_free_idx].write)
  else $error("clm_mem_port: read return for a write entry");
  a_out_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_out_r & wr_out_r) == '0)
  else $error("clm_mem_port: an id outstanding as a read and a write");
  a_ar_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid && i_arready |-> !rd_out_r[ar_idx_r] && !wr_out_r[ar_idx_r])
  else $error("clm_mem_port: ar on an id already outstanding");
  a_sent_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_sent_valid |-> !rd_out_r[wr_sent_idx] && !wr_out_r[wr_sent_idx])
  else $error("clm_mem_port: write on an id already outstanding");
  a_wack_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wack_valid |-> wr_out_r[wack_idx] && entry[wack_idx].write &&
                   !entry[wack_idx].maint && (entry[wack_idx].host == o_wack.host) &&
                   (entry[wack_idx].tag == o_wack.tag) && (entry[wack_idx].slot == o_wack.slot))
  else $error("clm_mem_port: write-accepted notice for an entry not on the dram");
  a_ret_foreseen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_ret_req == check_ret_req_nxt_r)
  else $error("clm_mem_port: ready lines differ from the return crossbar's lookahead");
  a_r_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r_valid_r |-> r_host_r == entry[r_idx_r].host)
  else $error("clm_mem_port: filled line's host differs from its entry");
  a_wack_before_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   b_valid_r && !entry[b_idx_r].maint |-> check_notice_r[b_idx_r])
  else $error("clm_mem_port: host write freed before its write-accepted notice");
`endif

endmodule
