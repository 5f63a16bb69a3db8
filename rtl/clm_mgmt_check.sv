module clm_mgmt_check
  import clm_pkg::*;
  import clm_mgmt_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 8,
    parameter int DEV_AW = 42,
    parameter int FMAP_ENTRIES = 2048,
    parameter int OWN_ENTRIES = 16384,
    localparam int MAP_CNT_W = $clog2(FMAP_ENTRIES + 1),
    localparam int OWN_CNT_W = $clog2(OWN_ENTRIES + 1)
) (
    // sequencer
    input  exec_state_e i_state,
    input  status_e     i_status,
    /* verilator lint_off UNUSEDSIGNAL */
    // no check reads the tag
    input  cmd_t        i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        i_cmd_pop,
    input  logic        i_done_take,
    input  logic        i_done_down,
    input  logic        i_done_owner,
    output exec_state_e o_state_nxt,
    output status_e     o_status_nxt,
    output win_cfg_t    o_window,

    // configuration and host state
    input logic     [EXT_LOG_W-1:0]                i_ext_log,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the enable bits are checked
    input win_cfg_t [NUM_HOSTS-1:0][  WINDOWS-1:0] i_win,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NUM_HOSTS-1:0]                i_stop,
    input logic     [NUM_HOSTS-1:0]                i_down_pend,
    input logic     [OWN_CNT_W-1:0]                i_not_free,
    input logic     [NUM_HOSTS-1:0][MAP_CNT_W-1:0] i_mapped,
    input logic                                    i_win_busy,

    // table reads
    input logic                  i_fmap_valid,
    input logic                  i_fmap_owner,
    input logic       [DX_W-1:0] i_fmap_dx,
    input own_entry_t            i_own,

    // maintenance engine, error log
    input logic                                i_op_ready,
    input logic                                i_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // a held operation is matched by host, kind and dx
    input mop_done_t                           i_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_HOSTS-1:0]           i_host_pending,
    input logic      [MOP_QUEUE-1:0]           i_pend_valid,
    input logic      [MOP_QUEUE-1:0][DX_W-1:0] i_pend_dx,
    input logic      [LOG_CNT_W-1:0]           i_log_count
);

  localparam int HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int SHIFT_W = 6;

  exec_state_e                  state_nxt;
  status_e                      status_nxt;

  // command fields
  /* verilator lint_off UNUSEDSIGNAL */
  // each command reads a few fields of the argument words
  logic        [    APB_DW-1:0] arg0;
  logic        [    APB_DW-1:0] arg1;
  logic        [    APB_DW-1:0] arg2;
  logic        [    APB_DW-1:0] arg3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    HOST_W-1:0] host_field;
  logic        [HOST_IDX_W-1:0] host;
  logic                         host_ok;
  logic        [      LX_W-1:0] lx_field;
  logic                         lx_ok;
  logic        [      DX_W-1:0] dx_field;
  logic                         dx_ok;
  logic        [   SHIFT_W-1:0] dev_shift;
  logic        [ MAX_HOSTS-1:0] host_bit;
  logic                         host_busy;
  logic                         held_release;
  logic                         arg_dx_busy;
  logic                         map_dx_busy;
  logic                         any_window;

  // window fields
  logic                         win_enable;
  logic        [    UNIT_W-1:0] win_base;
  logic        [    UNIT_W-1:0] win_size;
  logic        [           4:0] win_ways;
  logic        [           3:0] win_gran;
  logic        [           3:0] win_pos;
  logic                         ways_ok;
  logic                         ways3;
  logic        [           2:0] ways_log;

  // a finished operation waiting on the done port is still pending until its record is pushed
  function automatic logic dx_pending(
      input logic [MOP_QUEUE-1:0] valid, input logic [MOP_QUEUE-1:0][DX_W-1:0] pend_dx,
      input logic held, input logic [DX_W-1:0] held_dx, input logic [DX_W-1:0] dx);
    logic hit;
    hit = held && (held_dx == dx);
    for (int k = 0; k < MOP_QUEUE; k++) begin
      if (valid[k] && (pend_dx[k] == dx)) hit = 1'b1;
    end
    return hit;
  endfunction

  // field decode
  assign arg0 = i_cmd.args[0*APB_DW+:APB_DW];
  assign arg1 = i_cmd.args[1*APB_DW+:APB_DW];
  assign arg2 = i_cmd.args[2*APB_DW+:APB_DW];
  assign arg3 = i_cmd.args[3*APB_DW+:APB_DW];

  assign host_field = arg0[HOST_W-1:0];
  assign host = host_field[HOST_IDX_W-1:0];
  assign host_ok = (32'(host_field) < NUM_HOSTS);
  assign host_bit = MAX_HOSTS'(1) << host_field;
  assign lx_field = arg1[LX_W-1:0];
  assign lx_ok = (32'(lx_field) < FMAP_ENTRIES);
  assign dx_field = arg2[DX_W-1:0];

  // pending operations
  assign host_busy = i_host_pending[host] || i_down_pend[host] ||
                     (i_done_valid && (i_done.op.host == host_field));
  assign held_release = i_done_valid && (i_done.op.kind != MOP_HOST_DOWN);
  assign arg_dx_busy = dx_pending(i_pend_valid, i_pend_dx, held_release, i_done.op.dx, dx_field);
  assign map_dx_busy = dx_pending(i_pend_valid, i_pend_dx, held_release, i_done.op.dx, i_fmap_dx);

  // dx limit: min(OWN_ENTRIES, 2^DEV_AW / E)
  assign dev_shift = SHIFT_W'(DEV_AW) - SHIFT_W'(i_ext_log);
  assign dx_ok = (32'(dx_field) < OWN_ENTRIES) && ((32'(dx_field) >> dev_shift) == '0);

  always_comb begin
    any_window = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int w = 0; w < WINDOWS; w++) begin
        if (i_win[h][w].enable) any_window = 1'b1;
      end
    end
  end

  // window decode
  assign win_enable = arg0[16];
  assign win_base   = arg1[UNIT_W-1:0];
  assign win_size   = arg2[UNIT_W-1:0];
  assign win_ways   = arg3[4:0];
  assign win_gran   = arg3[11:8];
  assign win_pos    = arg3[19:16];

  always_comb begin
    ways_ok  = 1'b1;
    ways3    = 1'b0;
    ways_log = 3'd0;
    case (win_ways)
      5'd1:  ways_log = 3'd0;
      5'd2:  ways_log = 3'd1;
      5'd4:  ways_log = 3'd2;
      5'd8:  ways_log = 3'd3;
      5'd16: ways_log = 3'd4;
      5'd3: begin
        ways3    = 1'b1;
        ways_log = 3'd0;
      end
      5'd6: begin
        ways3    = 1'b1;
        ways_log = 3'd1;
      end
      5'd12: begin
        ways3    = 1'b1;
        ways_log = 3'd2;
      end
      default: ways_ok = 1'b0;
    endcase
  end

  always_comb begin
    o_window = '0;
    if (win_enable) begin
      o_window.enable   = 1'b1;
      o_window.base     = win_base;
      o_window.size     = win_size;
      o_window.ways3    = ways3;
      o_window.ways_log = ways_log;
      o_window.gran_log = win_gran;
      o_window.pos      = win_pos;
    end
  end

  // command checks
  always_comb begin
    state_nxt  = i_state;
    status_nxt = i_status;
    case (i_state)
      E_IDLE: begin
        if (i_done_take) begin
          state_nxt = E_FINISH;
        end else if (i_cmd_pop) begin
          state_nxt = E_CHECK;
        end
      end

      E_CHECK: begin
        state_nxt  = E_RESP;
        status_nxt = ST_OK;
        case (i_cmd.opcode)
          OP_SET_EXTENT_SIZE: begin
            if ((arg0[4:0] < 5'(EXT_LOG_MIN)) || (arg0[4:0] > 5'(EXT_LOG_MAX))) begin
              status_nxt = ST_BAD_ARG;
            end else if ((i_not_free != '0) || any_window) begin
              status_nxt = ST_NOT_EMPTY;
            end
          end
          OP_SET_CHANNEL: begin
            if (((32'd1 << arg0[1:0]) > NUM_PORTS) || (arg0[7:4] < 4'(CGRAN_LOG_MIN)) ||
                (arg0[7:4] > 4'(CGRAN_LOG_MAX))) begin
              status_nxt = ST_BAD_ARG;
            end else if (i_not_free != '0) begin
              status_nxt = ST_NOT_EMPTY;
            end
          end
          OP_SET_WINDOW: begin
            if (!host_ok || (win_enable && ((win_size == '0) ||
                ((32'(win_base) + 32'(win_size)) > (32'd1 << UNIT_W)) || !ways_ok ||
                (win_gran < 4'(HGRAN_LOG_MIN)) || (win_gran > 4'(HGRAN_LOG_MAX)) ||
                (5'(win_pos) >= win_ways)))) begin
              status_nxt = ST_BAD_ARG;
            end else if (host_busy) begin
              status_nxt = ST_BUSY;
            end else if (i_mapped[host] != '0) begin
              status_nxt = ST_NOT_EMPTY;
            end else begin
              state_nxt = E_WIN_START;
            end
          end
          OP_ADD_EXTENT, OP_SHARE_EXTENT: begin
            if (!host_ok || !lx_ok || !dx_ok) begin
              status_nxt = ST_BAD_ARG;
            end else if (host_busy || arg_dx_busy) begin
              status_nxt = ST_BUSY;
            end else begin
              state_nxt = E_FMAP_READ;
            end
          end
          OP_RELEASE_EXTENT: begin
            if (!host_ok || !lx_ok) begin
              status_nxt = ST_BAD_ARG;
            end else if (host_busy) begin
              status_nxt = ST_BUSY;
            end else begin
              state_nxt = E_FMAP_READ;
            end
          end
          OP_SET_QOS: begin
            if (!host_ok || (arg1[WEIGHT_W-1:0] == '0) || (arg3[QUOTA_W-1:0] < QUOTA_MIN) ||
                (arg3[QUOTA_W-1:0] > QUOTA_W'(TRK_ENTRIES))) begin
              status_nxt = ST_BAD_ARG;
            end else if (host_busy) begin
              status_nxt = ST_BUSY;
            end
          end
          OP_SET_ZERO_SHARE: begin
            if ((arg0[SHARE_W-1:0] == '0) || (arg0[SHARE_W-1:0] > SHARE_W'(256))) begin
              status_nxt = ST_BAD_ARG;
            end
          end
          OP_SET_LOAD_LEVELS: begin
            if ((arg0[THRESH_W-1:0] > arg1[THRESH_W-1:0]) ||
                (arg1[THRESH_W-1:0] > arg2[THRESH_W-1:0])) begin
              status_nxt = ST_BAD_ARG;
            end
          end
          OP_HOST_DOWN: begin
            if (!host_ok) begin
              status_nxt = ST_BAD_ARG;
            end else if (i_stop[host]) begin
              status_nxt = ST_ALREADY;
            end else begin
              state_nxt = E_DOWN_PUSH;
            end
          end
          OP_HOST_UP: begin
            if (!host_ok) begin
              status_nxt = ST_BAD_ARG;
            end else if (host_busy) begin
              status_nxt = ST_BUSY;
            end else if (!i_stop[host]) begin
              status_nxt = ST_ALREADY;
            end else begin
              state_nxt = E_UP_CLEAR;
            end
          end
          OP_READ_LOG: begin
            if (i_log_count == '0) begin
              status_nxt = ST_LOG_EMPTY;
            end else begin
              state_nxt = E_LOG_DATA;
            end
          end
          default: status_nxt = ST_BAD_OPCODE;
        endcase
      end

      // the map registers the read and its data, so the data arrives three cycles after the read
      E_FMAP_READ:  state_nxt = E_FMAP_ISSUE;
      E_FMAP_ISSUE: state_nxt = E_FMAP_WAIT;
      E_FMAP_WAIT:  state_nxt = E_FMAP_DATA;
      E_FMAP_DATA:  state_nxt = E_FMAP_CHECK;

      E_FMAP_CHECK: begin
        state_nxt = E_RESP;
        if (i_cmd.opcode == OP_RELEASE_EXTENT) begin
          if (!i_fmap_valid) begin
            status_nxt = ST_NOT_MAPPED;
          end else if (map_dx_busy) begin
            status_nxt = ST_BUSY;
          end else begin
            state_nxt = E_OWN_READ;
          end
        end else if (i_fmap_valid) begin
          status_nxt = ST_ALREADY;
        end else begin
          state_nxt = E_OWN_READ;
        end
      end

      E_OWN_READ: state_nxt = E_OWN_WAIT;
      E_OWN_WAIT: state_nxt = E_OWN_DATA;
      E_OWN_DATA: state_nxt = E_OWN_CHECK;

      // the engine queue is checked before any write, and no one else pushes to it
      E_OWN_CHECK: begin
        state_nxt = E_RESP;
        case (i_cmd.opcode)
          OP_ADD_EXTENT: begin
            if (i_own.state != OWN_FREE) begin
              status_nxt = ST_NOT_FREE;
            end else begin
              state_nxt = E_COMMIT;
            end
          end
          OP_SHARE_EXTENT: begin
            if (i_own.state != OWN_OWNED) begin
              status_nxt = ST_NOT_OWNED;
            end else if ((i_own.owner == host_field) || ((i_own.sharers & host_bit) != '0)) begin
              status_nxt = ST_ALREADY;
            end else begin
              state_nxt = E_COMMIT;
            end
          end
          default: begin
            if (i_fmap_owner && (i_own.sharers != '0)) begin
              status_nxt = ST_HAS_SHARERS;
            end else if (!i_op_ready) begin
              status_nxt = ST_BUSY;
            end else begin
              state_nxt = E_RELEASE;
            end
          end
        endcase
      end

      E_COMMIT:       state_nxt = E_RESP;
      E_RELEASE:      state_nxt = i_op_ready ? E_RESP : E_RELEASE_PUSH;
      E_RELEASE_PUSH: if (i_op_ready) state_nxt = E_RESP;
      E_DOWN_PUSH:    state_nxt = E_RESP;
      E_UP_CLEAR:     state_nxt = E_RESP;
      E_WIN_START:    state_nxt = E_WIN_WAIT;
      E_WIN_WAIT:     if (!i_win_busy) state_nxt = E_RESP;
      E_LOG_DATA:     state_nxt = E_RESP;
      E_RESP:         state_nxt = E_IDLE;

      E_FINISH: begin
        if (i_done_down || i_done_owner) begin
          state_nxt = E_FINISH_PUSH;
        end else begin
          state_nxt = E_FINISH_WAIT;
        end
      end
      E_FINISH_WAIT:  state_nxt = E_FINISH_DATA;
      E_FINISH_DATA:  state_nxt = E_FINISH_WRITE;
      E_FINISH_WRITE: state_nxt = E_FINISH_PUSH;
      E_FINISH_PUSH:  state_nxt = E_IDLE;
      default:        state_nxt = E_IDLE;
    endcase
  end

  assign o_state_nxt  = state_nxt;
  assign o_status_nxt = status_nxt;

endmodule
