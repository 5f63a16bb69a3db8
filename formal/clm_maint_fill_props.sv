module clm_maint_fill_props
  import clm_pkg::*;
#(
    parameter  int NUM_HOSTS  = 2,
    parameter  int NUM_PORTS  = 2,
    parameter  int DEV_AW     = 38,
    localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int COUNT_W    = EXT_LINE_W + 1,
    localparam int MODEL_W    = DX_W + EXT_LINE_W + 1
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
    input logic i_mark,

    // watched port and line of the extent on that port, changed only in reset
    input logic [PORT_IDX_W-1:0] i_watch_port,
    input logic [EXT_LINE_W-1:0] i_watch_offset
);

  clm_maint_props #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_PORTS(NUM_PORTS),
      .DEV_AW   (DEV_AW)
  ) u_props (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ext_log       (i_ext_log),
      .i_chan          (i_chan),
      .i_op_valid      (i_op_valid),
      .i_op            (i_op),
      .i_done_ready    (i_done_ready),
      .i_host_pend_busy(i_host_pend_busy),
      .i_trk_busy      (i_trk_busy),
      .i_zero_grant    (i_zero_grant),
      .i_zero_done     (i_zero_done),
      .i_zero_error    (i_zero_error),
      .i_mark          (i_mark)
  );

  // engine outputs and the watched release, from the maintenance wrapper
  logic [NUM_PORTS-1:0]              zero_valid;
  logic [NUM_PORTS-1:0][LINE_AW-1:0] zero_line;
  logic                              zero_active;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] zero_open;
  logic                              marked;
  logic                              marked_head;
  mop_t                              marked_op;

  assign zero_valid  = u_props.zero_valid;
  assign zero_line   = u_props.zero_line;
  assign zero_active = u_props.zero_active;
  assign zero_open   = u_props.zero_open_r;
  assign marked      = u_props.marked_r;
  assign marked_head = u_props.marked_head;
  assign marked_op   = u_props.marked_op_r;

  // port-local lines [(dx * E) >> P, ((dx + 1) * E) >> P) of the watched release, E in lines
  logic [EXT_LOG_W-1:0] extent_line_log;
  logic [  MODEL_W-1:0] device_lines;
  logic [  MODEL_W-1:0] extent_first;
  logic [  MODEL_W-1:0] extent_end;
  logic [  MODEL_W-1:0] extent_lines;
  logic [NUM_PORTS-1:0] port_used;

  assign extent_line_log = i_ext_log - EXT_LOG_W'(LINE_OFF_W);
  assign extent_first = (MODEL_W'(marked_op.dx) << extent_line_log) >> i_chan.ports_log;
  assign extent_end = ((MODEL_W'(marked_op.dx) + MODEL_W'(1)) << extent_line_log) >> i_chan.ports_log;
  assign extent_lines = extent_end - extent_first;
  assign device_lines = MODEL_W'(1) << (DEV_AW - LINE_OFF_W);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_used
    assign port_used[p] = (p < (1 << i_chan.ports_log));
  end

  // offers and the watched line
  logic [NUM_PORTS-1:0] offer_outside;
  logic [  MODEL_W-1:0] watch_line;
  logic                 watch_in_extent;
  logic                 watch_offer;
  logic                 watch_write;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      offer_outside[p] = zero_valid[p] && (!port_used[p] ||
          (MODEL_W'(zero_line[p]) < extent_first) || (MODEL_W'(zero_line[p]) >= extent_end));
    end
  end

  assign watch_line = extent_first + MODEL_W'(i_watch_offset);
  assign watch_in_extent = port_used[i_watch_port] && (MODEL_W'(i_watch_offset) < extent_lines);
  assign watch_offer = zero_valid[i_watch_port] && (MODEL_W'(zero_line[i_watch_port]) == watch_line);
  assign watch_write = watch_offer && i_zero_grant[i_watch_port];

  // writes of the watched line in the pass so far, counted while the watched release runs
  logic       active_r;
  logic       pass_start;
  logic [1:0] written;
  logic [1:0] written_r;
  logic       drained;
  logic       drained_r;

  assign pass_start = zero_active && !active_r;
  assign written    = pass_start ? 2'd0 : written_r;
  assign drained    = zero_active && (zero_valid == '0) && (zero_open == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= 1'b0;
      written_r <= 2'd0;
      drained_r <= 1'b0;
    end else begin
      active_r  <= zero_active;
      written_r <= written + 2'((marked_head && watch_write) && (written != 2'd3));
      drained_r <= drained;
    end
  end

  // walker state, for the induction lemma
  logic [          2:0]              dut_state;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] walker_issue_left;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] walker_done_left;
  logic [NUM_PORTS-1:0][LINE_AW-1:0] walker_line;
  logic [  MODEL_W-1:0]              watch_issued;
  logic                              lemma_fill;

  localparam logic [2:0] STATE_FILL = 3'd3;

  assign dut_state         = u_props.dut_state;
  assign walker_issue_left = u_props.walker_issue_left;
  assign walker_done_left  = u_props.walker_done_left;
  assign walker_line       = zero_line;

  assign watch_issued      = extent_lines - MODEL_W'(walker_issue_left[i_watch_port]);

  always_comb begin
    lemma_fill = !marked || (MODEL_W'(marked_op.dx) << extent_line_log) < device_lines;
    if (marked_head && (dut_state == STATE_FILL)) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_used[p]) begin
          if ((MODEL_W'(walker_done_left[p]) > extent_lines) ||
              (MODEL_W'(walker_line[p]) !=
               extent_lines - MODEL_W'(walker_issue_left[p]) + extent_first))
            lemma_fill = 1'b0;
          if (!active_r && (MODEL_W'(walker_issue_left[p]) != extent_lines)) lemma_fill = 1'b0;
        end else if (walker_done_left[p] != '0) begin
          lemma_fill = 1'b0;
        end
      end
      if (active_r &&
          (written_r != 2'(port_used[i_watch_port] && (MODEL_W'(i_watch_offset) < watch_issued))))
        lemma_fill = 1'b0;
    end
  end

  // watched choice as last seen
  logic [PORT_IDX_W-1:0] watch_port_r;
  logic [EXT_LINE_W-1:0] watch_offset_r;

  always_ff @(posedge i_clk) begin
    watch_port_r   <= i_watch_port;
    watch_offset_r <= i_watch_offset;
  end

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  f_watch_stable :
  assume property (@(posedge i_clk) first_cycle_r || !i_rst_n ||
                   ((i_watch_port == watch_port_r) && (i_watch_offset == watch_offset_r)));
  f_watch_range :
  assume property (@(posedge i_clk) 32'(i_watch_port) < NUM_PORTS);

  // a release names a dx below DX_LIMIT, so its extent lies within the device
  f_dx_range :
  assume property (@(posedge i_clk) !i_rst_n || !i_op_valid || (i_op.kind == MOP_HOST_DOWN) ||
                   ((MODEL_W'(i_op.dx) << extent_line_log) < device_lines));

  // lines offered only in a pass, each within the extent and not yet written in the pass
  f_fill_in_pass :
  assert property (@(posedge i_clk) !i_rst_n || (zero_valid == '0) || zero_active);
  f_fill_range :
  assert property (@(posedge i_clk) !i_rst_n || !marked_head || (offer_outside == '0));
  f_fill_once :
  assert property (@(posedge i_clk) !i_rst_n || !marked_head || !watch_offer || (written == 2'd0));

  // a pass that ended wrote the watched line exactly once
  f_fill_all :
  assert property (@(posedge i_clk) !i_rst_n || !active_r || zero_active || !marked_head ||
                   !watch_in_extent || (written_r == 2'd1));

  // a pass with no line offered and no write open ends
  f_fill_ends :
  assert property (@(posedge i_clk) !i_rst_n || !drained_r || !zero_active);

  f_lemma_fill :
  assert property (@(posedge i_clk) !i_rst_n || lemma_fill);
`else
  m_watch_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> $stable(
      i_watch_port
  ) && $stable(
      i_watch_offset
  ));
  m_dx_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_op_valid && (i_op.kind != MOP_HOST_DOWN) |->
                   (MODEL_W'(i_op.dx) << extent_line_log) < device_lines);

  a_fill_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (zero_valid != '0) |-> zero_active);
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marked_head |-> (offer_outside == '0));
  a_fill_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   marked_head && watch_offer |-> (written == 2'd0));
  a_fill_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active_r && !zero_active && marked_head && watch_in_extent |->
                   (written_r == 2'd1));
  a_fill_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drained |=> !zero_active);
  a_lemma_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_fill);
`endif

endmodule
