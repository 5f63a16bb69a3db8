module clm_maint_props
  import clm_pkg::*;
#(
    parameter  int NUM_HOSTS  = 2,
    parameter  int NUM_PORTS  = 2,
    parameter  int DEV_AW     = 38,
    localparam int HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1,
    localparam int QUEUE_W    = $clog2(MOP_QUEUE + 1),
    localparam int SLOT_IDX_W = $clog2(MOP_QUEUE),
    localparam int COUNT_W    = EXT_LINE_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      [EXT_LOG_W-1:0] i_ext_log,
    input chan_cfg_t                 i_chan,

    input logic i_op_valid,
    input mop_t i_op,
    input logic i_done_ready,

    input logic [NUM_HOSTS-1:0][          1:0]      i_host_pend_busy,
    input logic [NUM_PORTS-1:0][NUM_HOSTS-1:0][1:0] i_trk_busy,

    input logic [NUM_PORTS-1:0] i_zero_grant,
    input logic [NUM_PORTS-1:0] i_zero_done,
    input logic [NUM_PORTS-1:0] i_zero_error,

    // watched release, marked in the cycle it is accepted
    input logic i_mark
);

  logic                                   op_ready;
  logic                                   done_valid;
  mop_done_t                              done;
  logic      [NUM_HOSTS-1:0]              host_pending;
  logic      [MOP_QUEUE-1:0]              pend_valid;
  logic      [MOP_QUEUE-1:0][   DX_W-1:0] pend_dx;
  logic      [NUM_HOSTS-1:0]              fence_pending;
  logic      [NUM_PORTS-1:0]              zero_valid;
  logic      [NUM_PORTS-1:0][LINE_AW-1:0] zero_line;
  logic                                   zero_active;
  logic      [   HOST_W-1:0]              zero_host;

  clm_maint #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_PORTS(NUM_PORTS),
      .DEV_AW   (DEV_AW)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ext_log       (i_ext_log),
      .i_chan          (i_chan),
      .i_op_valid      (i_op_valid),
      .i_op            (i_op),
      .o_op_ready      (op_ready),
      .o_done_valid    (done_valid),
      .o_done          (done),
      .i_done_ready    (i_done_ready),
      .o_host_pending  (host_pending),
      .o_pend_valid    (pend_valid),
      .o_pend_dx       (pend_dx),
      .i_host_pend_busy(i_host_pend_busy),
      .i_trk_busy      (i_trk_busy),
      .o_fence_pending (fence_pending),
      .o_zero_valid    (zero_valid),
      .o_zero_line     (zero_line),
      .i_zero_grant    (i_zero_grant),
      .i_zero_done     (i_zero_done),
      .i_zero_error    (i_zero_error),
      .o_zero_active   (zero_active),
      .o_zero_host     (zero_host)
  );

  // handshakes seen from outside
  logic release_take;
  logic done_free_r;
  logic done_new;
  logic release_done;

  assign release_take = i_op_valid && op_ready && (i_op.kind != MOP_HOST_DOWN);

  // the engine registers the host busy bits, so its fence sees them a cycle late
  logic [NUM_HOSTS-1:0][1:0] host_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_busy_r <= '0;
    end else begin
      host_busy_r <= i_host_pend_busy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_free_r <= 1'b1;
    end else begin
      done_free_r <= !done_valid || i_done_ready;
    end
  end

  // a completion is new when the done register was free in the cycle before
  assign done_new = done_valid && done_free_r;
  assign release_done = done_new && (done.op.kind != MOP_HOST_DOWN);

  // host-downs offered as management offers them, never for a host already going down
  logic [NUM_HOSTS-1:0] down_open_r;
  logic                 down_offer;
  logic                 down_offer_ok;

  assign down_offer    = i_op_valid && (i_op.kind == MOP_HOST_DOWN);
  assign down_offer_ok = !down_offer || !down_open_r[i_op.host[HOST_IDX_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_open_r <= '0;
    end else begin
      if (done_new && (done.op.kind == MOP_HOST_DOWN)) begin
        down_open_r[done.op.host[HOST_IDX_W-1:0]] <= 1'b0;
      end
      if (down_offer) down_open_r[i_op.host[HOST_IDX_W-1:0]] <= 1'b1;
    end
  end

  // releases accepted and not completed, in acceptance order
  logic [QUEUE_W-1:0] pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + QUEUE_W'(release_take) - QUEUE_W'(release_done);
    end
  end

  // watched release and the releases ahead of it
  logic                  marked_r;
  mop_t                  marked_op_r;
  logic [   QUEUE_W-1:0] older_r;
  logic                  mark_take;
  logic                  marked_head;
  logic                  marked_done;
  logic [HOST_IDX_W-1:0] marked_host;
  logic                  old_epoch_busy;
  logic                  fence_seen_r;

  assign mark_take   = release_take && i_mark && !marked_r;
  assign marked_head = marked_r && (older_r == '0);
  assign marked_done = marked_head && release_done;
  assign marked_host = marked_op_r.host[HOST_IDX_W-1:0];

  always_comb begin
    old_epoch_busy = host_busy_r[marked_host][marked_op_r.epoch];
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_trk_busy[p][marked_host][marked_op_r.epoch]) old_epoch_busy = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marked_r <= 1'b0;
    end else if (mark_take) begin
      marked_r <= 1'b1;
    end else if (marked_done) begin
      marked_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mark_take) begin
      marked_op_r  <= i_op;
      older_r      <= pending_r - QUEUE_W'(release_done);
      fence_seen_r <= 1'b0;
    end else begin
      if (release_done && (older_r != '0)) older_r <= older_r - 1'b1;
      if (marked_head && !old_epoch_busy) fence_seen_r <= 1'b1;
    end
  end

  // zero-fill writes granted and not yet answered, per port
  logic [NUM_PORTS-1:0][COUNT_W-1:0] zero_open_r;
  logic [NUM_PORTS-1:0]              zero_open_nonzero;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) zero_open_nonzero[p] = (zero_open_r[p] != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_open_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        zero_open_r[p] <= zero_open_r[p] + COUNT_W'(zero_valid[p] && i_zero_grant[p]) -
            COUNT_W'(i_zero_done[p]);
      end
    end
  end

  // state encoding of clm_maint
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_FENCE = 3'd1;
  localparam logic [2:0] STATE_SETUP = 3'd2;
  localparam logic [2:0] STATE_FILL = 3'd3;
  localparam logic [2:0] STATE_REPORT = 3'd4;

  // engine state seen from outside, for the induction lemmas
  logic [           2:0]              dut_state;
  logic [SLOT_IDX_W-1:0]              dut_head;
  logic [SLOT_IDX_W-1:0]              dut_tail;
  logic [  SLOT_IDX_W:0]              dut_count;
  logic [ MOP_QUEUE-1:0]              dut_slot_valid;
  mop_t [ MOP_QUEUE-1:0]              dut_slot_op;
  logic [ NUM_PORTS-1:0][COUNT_W-1:0] walker_issue_left;
  logic [ NUM_PORTS-1:0][COUNT_W-1:0] walker_done_left;
  logic [ NUM_PORTS-1:0]              walker_valid;
  logic [ NUM_PORTS-1:0]              walker_finished;
  logic                               lemma_queue;
  logic                               lemma_walker;
  logic                               lemma_marked;

  assign dut_state      = 3'(u_dut.state_r);
  assign dut_head       = u_dut.head_r;
  assign dut_tail       = u_dut.tail_r;
  assign dut_count      = u_dut.count_r;
  assign dut_slot_valid = u_dut.slot_valid_r;
  assign dut_slot_op    = u_dut.slot_op_r;

  // a walker takes a grant into its registers one cycle late
  logic [NUM_PORTS-1:0]              walker_grant_r;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] walker_issue_left_r;
  logic [NUM_PORTS-1:0]              walker_valid_r;
  logic [NUM_PORTS-1:0]              walker_more_r;
  logic [NUM_PORTS-1:0]              walker_line_ready;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign walker_grant_r[p] = u_dut.g_walker[p].u_walker.grant_r;
    assign walker_issue_left_r[p] = u_dut.g_walker[p].u_walker.issue_left_r;
    assign walker_valid_r[p] = u_dut.g_walker[p].u_walker.valid_r;
    assign walker_more_r[p] = u_dut.g_walker[p].u_walker.more_r;
    assign walker_line_ready[p] = (u_dut.g_walker[p].u_walker.line_next_r ==
                                   u_dut.g_walker[p].u_walker.line_r + 1'b1) &&
        (u_dut.g_walker[p].u_walker.offer_stays_r != walker_grant_r[p]);
    assign walker_issue_left[p] = walker_issue_left_r[p] - COUNT_W'(walker_grant_r[p]);
    assign walker_done_left[p] = u_dut.g_walker[p].u_walker.done_left_r;
    assign walker_valid[p] = zero_valid[p];
    assign walker_finished[p] = u_dut.g_walker[p].u_walker.finished_r;
  end

  always_comb begin
    lemma_queue = (32'(dut_count) <= MOP_QUEUE) &&
        (pending_r == QUEUE_W'(dut_count) + QUEUE_W'(release_done)) &&
        (dut_tail == dut_head + SLOT_IDX_W'(dut_count)) && (dut_state <= STATE_REPORT) &&
        ((dut_state == STATE_IDLE) || dut_slot_valid[dut_head]) &&
        (!done_valid || (done.op.kind != mop_kind_e'(2'd3)));
    for (int i = 0; i < MOP_QUEUE; i++) begin
      logic [SLOT_IDX_W-1:0] offset;
      offset = SLOT_IDX_W'(i) - dut_head;
      if (dut_slot_valid[i] != ((32'(offset) < 32'(dut_count)) || (32'(dut_count) == MOP_QUEUE)))
        lemma_queue = 1'b0;
      if (dut_slot_valid[i] && ((dut_slot_op[i].kind == MOP_HOST_DOWN) ||
                                (dut_slot_op[i].kind == mop_kind_e'(2'd3)) ||
                                (32'(dut_slot_op[i].host) >= NUM_HOSTS)))
        lemma_queue = 1'b0;
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (u_dut.down_pending_r[h] && (u_dut.down_op_r[h].kind != MOP_HOST_DOWN)) lemma_queue = 1'b0;
      if (u_dut.down_pending_r[h] && !down_open_r[h]) lemma_queue = 1'b0;
      if (u_dut.down_pending_r[h] && (32'(u_dut.down_op_r[h].host) != h)) lemma_queue = 1'b0;
    end
    if (u_dut.host_busy_r != host_busy_r) lemma_queue = 1'b0;
    if (done_new && (done.op.kind == MOP_HOST_DOWN) &&
        u_dut.down_pending_r[done.op.host[HOST_IDX_W-1:0]])
      lemma_queue = 1'b0;
  end

  always_comb begin
    lemma_walker = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ((zero_open_r[p] != walker_done_left[p] - walker_issue_left[p]) ||
          (walker_done_left[p] < walker_issue_left[p]) ||
          (walker_valid[p] != (walker_issue_left[p] != '0)) ||
          (walker_finished[p] != (walker_done_left[p] == '0)) ||
          ((dut_state != STATE_FILL) && (walker_done_left[p] != '0)))
        lemma_walker = 1'b0;
      if ((walker_grant_r[p] && (walker_issue_left_r[p] == '0)) ||
          (walker_valid_r[p] != (walker_issue_left_r[p] != '0)) ||
          (walker_more_r[p] != (walker_issue_left_r[p] > COUNT_W'(1))) || !walker_line_ready[p])
        lemma_walker = 1'b0;
    end
    if (((dut_state == STATE_SETUP) || (dut_state == STATE_FILL)) &&
        (dut_slot_op[dut_head].kind != MOP_RELEASE_OWNER))
      lemma_walker = 1'b0;
  end

  // the watched release sits older_r places behind the head, less one completing now
  logic [QUEUE_W-1:0] marked_offset;

  assign marked_offset = older_r - QUEUE_W'(release_done);

  always_comb begin
    lemma_marked = 1'b1;
    if (marked_r && !marked_done) begin
      if ((marked_offset >= QUEUE_W'(dut_count)) || (older_r >= pending_r) ||
          (dut_slot_op[dut_head+SLOT_IDX_W'(marked_offset)] != marked_op_r))
        lemma_marked = 1'b0;
      if ((marked_offset == '0) && !release_done && (dut_state >= STATE_SETUP) && !fence_seen_r)
        lemma_marked = 1'b0;
    end
  end

  // configuration as last seen
  logic      [EXT_LOG_W-1:0] ext_log_r;
  chan_cfg_t                 chan_r;

  always_ff @(posedge i_clk) begin
    ext_log_r <= i_ext_log;
    chan_r    <= i_chan;
  end

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  f_start_in_reset :
  assume property (@(posedge i_clk) !first_cycle_r || !i_rst_n);

  // configuration held while operations run, within the build
  f_config_stable :
  assume property (@(posedge i_clk) first_cycle_r || !i_rst_n ||
                   ((i_ext_log == ext_log_r) && (i_chan == chan_r)));
  f_config_range :
  assume property (@(posedge i_clk) (i_ext_log >= EXT_LOG_W'(EXT_LOG_MIN)) &&
                   (i_ext_log <= EXT_LOG_W'(EXT_LOG_MAX)) && ((1 << i_chan.ports_log) <= NUM_PORTS));

  // operations as management hands them over
  f_op :
  assume property (@(posedge i_clk) !i_rst_n || !i_op_valid ||
                   ((i_op.kind != mop_kind_e'(2'd3)) && (32'(i_op.host) < NUM_HOSTS)));
  f_down_once :
  assume property (@(posedge i_clk) !i_rst_n || down_offer_ok);

  // zero-fill lines granted only when offered, answered only when granted
  f_zero_grant :
  assume property (@(posedge i_clk) !i_rst_n || ((i_zero_grant & ~zero_valid) == '0));
  f_zero_done :
  assume property (@(posedge i_clk) !i_rst_n || ((i_zero_done & ~zero_open_nonzero) == '0));

  // a release done only after its fence and every zero-fill answer
  f_fence_done :
  assert property (@(posedge i_clk) !i_rst_n || !marked_done || fence_seen_r);
  f_done_op :
  assert property (@(posedge i_clk) !i_rst_n || !marked_done || (done.op == marked_op_r));
  f_zero_after_fence :
  assert property (@(posedge i_clk) !i_rst_n || !marked_head || (zero_valid == '0) ||
                   (fence_seen_r && (marked_op_r.kind == MOP_RELEASE_OWNER)));
  f_zero_acked :
  assert property (@(posedge i_clk) !i_rst_n || !release_done || (zero_open_r == '0));

  // induction lemmas
  f_lemma_queue :
  assert property (@(posedge i_clk) !i_rst_n || lemma_queue);
  f_lemma_walker :
  assert property (@(posedge i_clk) !i_rst_n || lemma_walker);
  f_lemma_marked :
  assert property (@(posedge i_clk) !i_rst_n || lemma_marked);
`else
  m_config_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> $stable(
      i_ext_log
  ) && $stable(
      i_chan
  ));
  m_config_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_ext_log >= EXT_LOG_W'(EXT_LOG_MIN)) && (i_ext_log <= EXT_LOG_W'(EXT_LOG_MAX))
                   && ((1 << i_chan.ports_log) <= NUM_PORTS));
  m_op :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_op_valid |-> (i_op.kind != mop_kind_e'(2'd3)) && (32'(i_op.host) < NUM_HOSTS));
  m_down_once :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) down_offer_ok);
  m_zero_grant :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (i_zero_grant & ~zero_valid) == '0);
  m_zero_done :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_zero_done != '0) |-> (i_zero_done & ~zero_open_nonzero) == '0);

  a_fence_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marked_done |-> fence_seen_r);
  a_done_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marked_done |-> done.op == marked_op_r);
  a_zero_after_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   marked_head && (zero_valid != '0) |->
                   fence_seen_r && (marked_op_r.kind == MOP_RELEASE_OWNER));
  a_zero_acked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_done |-> zero_open_r == '0);
  a_lemma_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_queue);
  a_lemma_walker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_walker);
  a_lemma_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_marked);
`endif

endmodule
