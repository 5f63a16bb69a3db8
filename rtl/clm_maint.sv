module clm_maint
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 8,
    parameter int DEV_AW = 42
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      [EXT_LOG_W-1:0] i_ext_log,
    // the granule and the fold leave an extent's port-local range unchanged
    /* verilator lint_off UNUSEDSIGNAL */
    input chan_cfg_t                 i_chan,
    /* verilator lint_on UNUSEDSIGNAL */

    // operations, a host-down taken at once and a release while the queue has room
    input  logic                                i_op_valid,
    input  mop_t                                i_op,
    output logic                                o_op_ready,
    output logic                                o_done_valid,
    output mop_done_t                           o_done,
    input  logic                                i_done_ready,
    output logic      [NUM_HOSTS-1:0]           o_host_pending,
    output logic      [MOP_QUEUE-1:0]           o_pend_valid,
    output logic      [MOP_QUEUE-1:0][DX_W-1:0] o_pend_dx,

    // fence
    input  logic [NUM_HOSTS-1:0][          1:0]      i_host_pend_busy,
    input  logic [NUM_PORTS-1:0][NUM_HOSTS-1:0][1:0] i_trk_busy,
    output logic [NUM_HOSTS-1:0]                     o_fence_pending,

    // zero-fill
    output logic [NUM_PORTS-1:0]              o_zero_valid,
    output logic [NUM_PORTS-1:0][LINE_AW-1:0] o_zero_line,
    input  logic [NUM_PORTS-1:0]              i_zero_grant,
    input  logic [NUM_PORTS-1:0]              i_zero_done,
    input  logic [NUM_PORTS-1:0]              i_zero_error,
    output logic                              o_zero_active,
    output logic [   HOST_W-1:0]              o_zero_host
);

  localparam int SLOT_IDX_W = $clog2(MOP_QUEUE);
  localparam int COUNT_W = EXT_LINE_W + 1;
  localparam int HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int SHIFT_W = EXT_LOG_W;
  localparam int DEVICE_LINE_W = DEV_AW - LINE_OFF_W;

  typedef enum logic [2:0] {
    S_IDLE,
    S_FENCE,
    S_SETUP,
    S_FILL,
    S_REPORT
  } state_e;

  // release queue
  logic    [ MOP_QUEUE-1:0]                slot_valid_r;
  mop_t    [ MOP_QUEUE-1:0]                slot_op_r;
  logic    [SLOT_IDX_W-1:0]                head_r;
  logic    [SLOT_IDX_W-1:0]                tail_r;
  logic    [  SLOT_IDX_W:0]                count_r;
  logic                                    queue_full;
  mop_t                                    head_op;

  // running operation
  state_e                                  state_r;
  state_e                                  state_nxt;
  logic                                    retry_r;
  logic                                    retry_nxt;
  status_e                                 status_r;
  status_e                                 status_nxt;
  logic                                    fence_clear;
  logic                                    fill_finished;
  logic                                    fill_error;
  logic                                    release_report;

  // host-down bits
  logic    [ NUM_HOSTS-1:0]                down_pending_r;
  logic    [ NUM_HOSTS-1:0]                down_armed_r;
  logic    [ NUM_HOSTS-1:0][MOP_QUEUE-1:0] down_wait_r;
  mop_t    [ NUM_HOSTS-1:0]                down_op_r;
  logic    [ NUM_HOSTS-1:0]                host_idle;
  logic    [ NUM_HOSTS-1:0]                down_waiting;
  logic    [ MOP_QUEUE-1:0]                op_host_slots;
  logic    [ NUM_HOSTS-1:0]                down_ready;
  logic    [ NUM_HOSTS-1:0]                down_pick;
  logic    [HOST_IDX_W-1:0]                down_idx;
  logic                                    down_report;

  // handshakes
  logic    [ NUM_HOSTS-1:0][          1:0] host_busy_r;
  logic                                    op_fire;
  logic                                    op_release;
  logic                                    op_down;
  logic                                    done_free;
  logic    [ MOP_QUEUE-1:0]                retire_mask;
  logic                                    retire;

  // zero-fill setup
  logic    [   SHIFT_W-1:0]                line_shift;
  logic    [   LINE_AW-1:0]                first_line;
  logic    [   COUNT_W-1:0]                port_count;
  logic    [ NUM_PORTS-1:0]                walker_finished;
  logic    [ NUM_PORTS-1:0]                walker_error;
  logic                                    walker_start;

  assign head_op    = slot_op_r[head_r];
  assign queue_full = (count_r == (SLOT_IDX_W + 1)'(MOP_QUEUE));

  // operation handshake
  assign o_op_ready = !queue_full;
  assign op_fire    = i_op_valid && ((i_op.kind == MOP_HOST_DOWN) || !queue_full);
  assign op_down    = op_fire && (i_op.kind == MOP_HOST_DOWN);
  assign op_release = op_fire && (i_op.kind != MOP_HOST_DOWN);

  // The host ports' busy bits are registered where they enter, so the fence and host-down see
  // them a cycle late. Lines pass from a host count to a tracker count in one cycle, so the late
  // copy overlaps the tracker count and never hides a line.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_busy_r <= '0;
    end else begin
      host_busy_r <= i_host_pend_busy;
    end
  end

  // fence of the running operation
  always_comb begin
    fence_clear = !host_busy_r[head_op.host[HOST_IDX_W-1:0]][head_op.epoch];
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_trk_busy[p][head_op.host[HOST_IDX_W-1:0]][head_op.epoch]) fence_clear = 1'b0;
    end
  end

  assign fill_finished = (walker_finished == '1);
  assign fill_error    = (walker_error != '0);

  // operation sequence
  always_comb begin
    state_nxt  = state_r;
    retry_nxt  = retry_r;
    status_nxt = status_r;
    case (state_r)
      S_IDLE: begin
        if (slot_valid_r[head_r]) state_nxt = S_FENCE;
      end
      S_FENCE: begin
        if (fence_clear) begin
          retry_nxt  = 1'b0;
          status_nxt = ST_OK;
          state_nxt  = (head_op.kind == MOP_RELEASE_OWNER) ? S_SETUP : S_REPORT;
        end
      end
      S_SETUP: begin
        state_nxt = S_FILL;
      end
      S_FILL: begin
        if (fill_finished) begin
          if (fill_error && !retry_r) begin
            retry_nxt = 1'b1;
            state_nxt = S_SETUP;
          end else begin
            status_nxt = fill_error ? ST_ZERO_FAIL : ST_OK;
            state_nxt  = S_REPORT;
          end
        end
      end
      S_REPORT: begin
        if (release_report) state_nxt = S_IDLE;
      end
      default: state_nxt = S_IDLE;
    endcase
  end

  // host-down completion
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      host_idle[h] = (host_busy_r[h] == '0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_trk_busy[p][h] != '0) host_idle[h] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      down_waiting[h] = (down_wait_r[h] != '0);
    end
  end

  assign down_ready = down_pending_r & down_armed_r & host_idle & ~down_waiting;
  assign down_pick  = down_ready & (~down_ready + 1'b1);

  always_comb begin
    down_idx = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (down_pick[h]) down_idx = HOST_IDX_W'(h);
    end
  end

  // releases queued ahead of a new host-down
  always_comb begin
    for (int i = 0; i < MOP_QUEUE; i++) begin
      op_host_slots[i] = slot_valid_r[i] && (slot_op_r[i].host == i_op.host);
    end
  end

  // completions, a finished release ahead of host-down
  assign done_free      = !o_done_valid || i_done_ready;
  assign release_report = done_free && (state_r == S_REPORT);
  assign down_report    = done_free && !release_report && (down_ready != '0);
  assign retire         = release_report;
  assign retire_mask    = retire ? (MOP_QUEUE'(1) << head_r) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else if (release_report || down_report) begin
      o_done_valid <= 1'b1;
    end else if (i_done_ready) begin
      o_done_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_report) begin
      o_done.op     <= head_op;
      o_done.status <= status_r;
    end else if (down_report) begin
      o_done.op     <= down_op_r[down_idx];
      o_done.status <= ST_OK;
    end
  end

  // queue and host-down state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r   <= '0;
      head_r         <= '0;
      tail_r         <= '0;
      count_r        <= '0;
      state_r        <= S_IDLE;
      retry_r        <= 1'b0;
      status_r       <= ST_OK;
      down_pending_r <= '0;
      down_armed_r   <= '0;
      down_wait_r    <= '0;
    end else begin
      state_r  <= state_nxt;
      retry_r  <= retry_nxt;
      status_r <= status_nxt;

      if (op_release) begin
        slot_valid_r[tail_r] <= 1'b1;
        tail_r               <= tail_r + 1'b1;
      end
      if (retire) begin
        slot_valid_r[head_r] <= 1'b0;
        head_r               <= head_r + 1'b1;
      end
      count_r <= count_r + (SLOT_IDX_W + 1)'(op_release) - (SLOT_IDX_W + 1)'(retire);

      down_armed_r <= down_pending_r;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        down_wait_r[h] <= down_wait_r[h] & ~retire_mask;
      end
      if (down_report) begin
        down_pending_r[down_idx] <= 1'b0;
        down_armed_r[down_idx]   <= 1'b0;
      end
      if (op_down) begin
        down_pending_r[i_op.host[HOST_IDX_W-1:0]] <= 1'b1;
        down_armed_r[i_op.host[HOST_IDX_W-1:0]]   <= 1'b0;
        down_wait_r[i_op.host[HOST_IDX_W-1:0]]    <= op_host_slots & ~retire_mask;
      end
    end
  end

  // queue payload
  always_ff @(posedge i_clk) begin
    if (op_release) slot_op_r[tail_r] <= i_op;
    if (op_down) down_op_r[i_op.host[HOST_IDX_W-1:0]] <= i_op;
  end

  // zero-fill range per port
  assign line_shift   = i_ext_log - SHIFT_W'(LINE_OFF_W) - SHIFT_W'(i_chan.ports_log);
  assign first_line   = LINE_AW'(DEVICE_LINE_W'(head_op.dx) << line_shift);
  assign port_count   = COUNT_W'(1) << line_shift;
  assign walker_start = (state_r == S_SETUP);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_walker
    logic port_used;
    assign port_used = (p < (1 << i_chan.ports_log));

    clm_maint_walker u_walker (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_start     (walker_start),
        .i_first_line(first_line),
        .i_count     (port_used ? port_count : '0),
        .o_finished  (walker_finished[p]),
        .o_error     (walker_error[p]),
        .o_zero_valid(o_zero_valid[p]),
        .o_zero_line (o_zero_line[p]),
        .i_zero_grant(i_zero_grant[p]),
        .i_zero_done (i_zero_done[p]),
        .i_zero_error(i_zero_error[p])
    );
  end

  // status outputs
  always_comb begin
    o_host_pending = down_pending_r;
    for (int i = 0; i < MOP_QUEUE; i++) begin
      if (slot_valid_r[i]) o_host_pending[slot_op_r[i].host[HOST_IDX_W-1:0]] = 1'b1;
    end
  end

  for (genvar i = 0; i < MOP_QUEUE; i++) begin : g_pend
    assign o_pend_valid[i] = slot_valid_r[i];
    assign o_pend_dx[i]    = slot_op_r[i].dx;
  end

  always_comb begin
    o_fence_pending = '0;
    if (state_r == S_FENCE) o_fence_pending[head_op.host[HOST_IDX_W-1:0]] = 1'b1;
  end

  assign o_zero_active = (state_r == S_FILL);
  assign o_zero_host   = head_op.host;

`ifndef SYNTHESIS
  logic done_stalled;
  int   slots_in_use;

  assign done_stalled = o_done_valid && !i_done_ready;
  assign slots_in_use = $countones(slot_valid_r);

  a_done_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_stalled |=> $stable(o_done));
  a_done_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_stalled |=> o_done_valid);
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (SLOT_IDX_W + 1)'(MOP_QUEUE));
  a_queue_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_in_use == 32'(count_r));
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_release |-> !queue_full);
  a_running_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r != S_IDLE) |-> slot_valid_r[head_r]);
  a_op_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_op_valid |-> (i_op.kind != mop_kind_e'(2'd3)));
  a_host_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_op_valid |-> (32'(i_op.host) < NUM_HOSTS));
  a_down_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   op_down |-> !down_pending_r[i_op.host[HOST_IDX_W-1:0]])
  else $error("clm_maint: host-down of a host already going down");
  a_ports_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   walker_start |-> ((1 << i_chan.ports_log) <= NUM_PORTS))
  else $error("clm_maint: channel setting uses more ports than the build has");
  a_extent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   walker_start |-> (i_ext_log >= EXT_LOG_W'(EXT_LOG_MIN))
                   && (i_ext_log <= EXT_LOG_W'(EXT_LOG_MAX)));
  a_zero_done_in_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_zero_done != '0) |-> (state_r == S_FILL))
  else $error("clm_maint: zero-fill completion outside a pass");
`endif

endmodule
