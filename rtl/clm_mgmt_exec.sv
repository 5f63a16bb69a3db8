module clm_mgmt_exec
  import clm_pkg::*;
  import clm_mgmt_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 8,
    parameter int DEV_AW = 42,
    parameter int FMAP_ENTRIES = 2048,
    parameter int OWN_ENTRIES = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    // command queue, responses, completion records
    input  logic  i_cmd_valid,
    input  cmd_t  i_cmd,
    output logic  o_cmd_pop,
    input  logic  i_resp_full,
    output logic  o_resp_push,
    output resp_t o_resp,
    input  logic  i_comp_full,
    output logic  o_comp_push,
    output comp_t o_comp,

    // error log
    input  logic       [LOG_CNT_W-1:0] i_log_count,
    output logic                       o_log_pop,
    input  log_entry_t                 i_log_head,

    // configuration
    output logic       [EXT_LOG_W-1:0]              o_ext_log,
    output chan_cfg_t                               o_chan,
    output win_cfg_t   [NUM_HOSTS-1:0][WINDOWS-1:0] o_win,
    output qos_cfg_t   [NUM_HOSTS-1:0]              o_qos,
    output level_cfg_t                              o_levels,
    output logic       [  SHARE_W-1:0]              o_zero_share,
    output logic       [NUM_HOSTS-1:0]              o_stop,
    output logic       [NUM_HOSTS-1:0]              o_restart,
    output logic                                    o_engine_busy,

    // extent map
    input  logic                        i_init_done,
    input  logic        [NUM_HOSTS-1:0] i_epoch,
    output logic                        o_upd_valid,
    output logic                        o_upd_write,
    output logic                        o_upd_flip,
    output logic        [   HOST_W-1:0] o_upd_host,
    output logic        [     LX_W-1:0] o_upd_lx,
    output fmap_entry_t                 o_upd_entry,
    /* verilator lint_off UNUSEDSIGNAL */
    // no check reads the permission bit
    input  fmap_entry_t                 i_upd_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input  logic      [MOP_QUEUE-1:0][DX_W-1:0] i_pend_dx
);

  localparam int HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int MAP_CNT_W = $clog2(FMAP_ENTRIES + 1);
  localparam int OWN_CNT_W = $clog2(OWN_ENTRIES + 1);
  localparam int OWN_LOG = $clog2(OWN_ENTRIES);

  exec_state_e                                 state_r;
  exec_state_e                                 state_nxt;
  cmd_t                                        cmd_r;
  status_e                                     status_r;
  status_e                                     status_nxt;
  logic                                        fmap_valid_r;
  logic                                        fmap_owner_r;
  logic        [      DX_W-1:0]                fmap_dx_r;
  own_entry_t                                  own_r;
  logic        [      DX_W-1:0]                dx_r;
  logic                                        op_epoch_r;
  mop_done_t                                   done_r;
  log_entry_t                                  entry_r;

  // configuration registers
  logic        [ EXT_LOG_W-1:0]                ext_log_r;
  chan_cfg_t                                   chan_r;
  win_cfg_t    [ NUM_HOSTS-1:0][  WINDOWS-1:0] win_r;
  qos_cfg_t    [ NUM_HOSTS-1:0]                qos_r;
  level_cfg_t                                  levels_r;
  logic        [   SHARE_W-1:0]                zero_share_r;
  logic        [ NUM_HOSTS-1:0]                stop_r;
  logic        [ NUM_HOSTS-1:0]                restart_r;
  logic        [ NUM_HOSTS-1:0]                down_pend_r;

  // occupancy counters, so no table is ever searched
  logic        [ OWN_CNT_W-1:0]                not_free_r;
  logic        [ NUM_HOSTS-1:0][MAP_CNT_W-1:0] mapped_r;

  // command fields
  /* verilator lint_off UNUSEDSIGNAL */
  // each command reads a few fields of the argument words
  logic        [    APB_DW-1:0]                arg0;
  logic        [    APB_DW-1:0]                arg1;
  logic        [    APB_DW-1:0]                arg2;
  logic        [    APB_DW-1:0]                arg3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    HOST_W-1:0]                host_field;
  logic        [HOST_IDX_W-1:0]                host;
  logic        [      LX_W-1:0]                lx_field;
  logic        [      DX_W-1:0]                dx_field;
  logic        [ MAX_HOSTS-1:0]                host_bit;
  logic        [     WIN_W-1:0]                win_index;
  win_cfg_t                                    win_new;

  // window base computation
  logic        [   WINDOWS-1:0]                win_enable_host;
  logic        [   WINDOWS-1:0][   UNIT_W-1:0] win_size_host;
  logic        [   WINDOWS-1:0]                win_ways3_host;
  logic        [   WINDOWS-1:0][          2:0] win_ways_log_host;
  logic        [   WINDOWS-1:0][          3:0] win_gran_log_host;
  logic        [   WINDOWS-1:0][          3:0] win_pos_host;
  logic                                        win_busy;
  logic                                        lbase_valid;
  logic        [     WIN_W-1:0]                lbase_index;
  logic        [   LBASE_W-1:0]                lbase;

  // finishing a done operation
  logic                                        done_take;
  logic        [HOST_IDX_W-1:0]                done_host;
  logic        [ MAX_HOSTS-1:0]                done_host_bit;
  logic                                        done_down;
  logic                                        done_owner;
  logic                                        done_free;

  // field decode
  assign arg0 = cmd_r.args[0*APB_DW+:APB_DW];
  assign arg1 = cmd_r.args[1*APB_DW+:APB_DW];
  assign arg2 = cmd_r.args[2*APB_DW+:APB_DW];
  assign arg3 = cmd_r.args[3*APB_DW+:APB_DW];

  assign host_field = arg0[HOST_W-1:0];
  assign host = host_field[HOST_IDX_W-1:0];
  assign host_bit = MAX_HOSTS'(1) << host_field;
  assign lx_field = arg1[LX_W-1:0];
  assign dx_field = arg2[DX_W-1:0];
  assign win_index = arg0[8+:WIN_W];

  // done operation, never offered before initialization because no operation has started
  assign o_done_ready = (state_r == E_IDLE) && !i_comp_full;
  assign done_take = o_done_ready && i_done_valid;
  assign done_host = done_r.op.host[HOST_IDX_W-1:0];
  assign done_host_bit = MAX_HOSTS'(1) << done_r.op.host;
  assign done_down = (done_r.op.kind == MOP_HOST_DOWN);
  assign done_owner = (done_r.op.kind == MOP_RELEASE_OWNER);
  assign done_free = done_owner && (done_r.status == ST_OK);

  assign o_cmd_pop     = (state_r == E_IDLE) && !done_take && i_cmd_valid && !i_resp_full &&
                         i_init_done;

  // command checks
  clm_mgmt_check #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_PORTS   (NUM_PORTS),
      .DEV_AW      (DEV_AW),
      .FMAP_ENTRIES(FMAP_ENTRIES),
      .OWN_ENTRIES (OWN_ENTRIES)
  ) u_check (
      .i_state       (state_r),
      .i_status      (status_r),
      .i_cmd         (cmd_r),
      .i_cmd_pop     (o_cmd_pop),
      .i_done_take   (done_take),
      .i_done_down   (done_down),
      .i_done_owner  (done_owner),
      .o_state_nxt   (state_nxt),
      .o_status_nxt  (status_nxt),
      .o_window      (win_new),
      .i_ext_log     (ext_log_r),
      .i_win         (win_r),
      .i_stop        (stop_r),
      .i_down_pend   (down_pend_r),
      .i_not_free    (not_free_r),
      .i_mapped      (mapped_r),
      .i_win_busy    (win_busy),
      .i_fmap_valid  (fmap_valid_r),
      .i_fmap_owner  (fmap_owner_r),
      .i_fmap_dx     (fmap_dx_r),
      .i_own         (own_r),
      .i_op_ready    (i_op_ready),
      .i_done_valid  (i_done_valid),
      .i_done        (i_done),
      .i_host_pending(i_host_pending),
      .i_pend_valid  (i_pend_valid),
      .i_pend_dx     (i_pend_dx),
      .i_log_count   (i_log_count)
  );

  // sequencer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= E_IDLE;
      status_r <= ST_OK;
    end else begin
      state_r  <= state_nxt;
      status_r <= status_nxt;
    end
  end

  // command datapath
  always_ff @(posedge i_clk) begin
    if (o_cmd_pop) cmd_r <= i_cmd;
    if (done_take) begin
      done_r <= i_done;
      dx_r   <= i_done.op.dx;
    end
    if ((state_r == E_FMAP_CHECK) && (state_nxt == E_OWN_READ)) begin
      dx_r <= (cmd_r.opcode == OP_RELEASE_EXTENT) ? fmap_dx_r : dx_field;
    end
    if (state_r == E_FMAP_DATA) begin
      fmap_valid_r <= i_upd_rdata.valid;
      fmap_owner_r <= i_upd_rdata.owner;
      fmap_dx_r    <= i_upd_rdata.dx;
    end
    if ((state_r == E_OWN_DATA) || (state_r == E_FINISH_DATA)) own_r <= i_own_rdata;
    if (state_r == E_OWN_CHECK) op_epoch_r <= i_epoch[host];
    if (state_r == E_LOG_DATA) entry_r <= i_log_head;
  end

  // configuration and host state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ext_log_r <= EXT_LOG_RESET;
      chan_r    <= chan_reset(NUM_PORTS);
      for (int h = 0; h < NUM_HOSTS; h++) begin
        for (int w = 0; w < WINDOWS; w++) win_r[h][w] <= '0;
      end
      for (int h = 0; h < NUM_HOSTS; h++) begin
        qos_r[h] <= QOS_RESET;
      end
      levels_r     <= '{level1: LEVEL1_RESET, level2: LEVEL2_RESET, level3: LEVEL3_RESET};
      zero_share_r <= ZERO_SHARE_RESET;
      stop_r       <= '0;
      restart_r    <= '0;
      down_pend_r  <= '0;
    end else begin
      restart_r <= '0;

      if ((state_r == E_CHECK) && (status_nxt == ST_OK)) begin
        case (cmd_r.opcode)
          OP_SET_EXTENT_SIZE: ext_log_r <= arg0[EXT_LOG_W-1:0];
          OP_SET_CHANNEL: begin
            chan_r.ports_log <= arg0[1:0];
            chan_r.gran_log  <= arg0[7:4];
            chan_r.fold      <= arg0[8];
          end
          OP_SET_WINDOW:      win_r[host][win_index] <= win_new;
          OP_SET_QOS: begin
            qos_r[host].weight <= arg1[WEIGHT_W-1:0];
            qos_r[host].cap    <= arg2[CAP_W-1:0];
            qos_r[host].quota  <= arg3[QUOTA_W-1:0];
          end
          OP_SET_ZERO_SHARE:  zero_share_r <= arg0[SHARE_W-1:0];
          OP_SET_LOAD_LEVELS: begin
            levels_r.level1 <= arg0[THRESH_W-1:0];
            levels_r.level2 <= arg1[THRESH_W-1:0];
            levels_r.level3 <= arg2[THRESH_W-1:0];
          end

          // the port stops a cycle before the engine sees the operation
          OP_HOST_DOWN: begin
            stop_r[host]      <= 1'b1;
            down_pend_r[host] <= 1'b1;
          end
          OP_HOST_UP: restart_r[host] <= 1'b1;
          default:    ;
        endcase
      end

      if (lbase_valid) win_r[host][lbase_index].lbase <= lbase;

      if (state_r == E_UP_CLEAR) stop_r[host] <= 1'b0;

      if ((state_r == E_FINISH) && done_down) down_pend_r[done_host] <= 1'b0;
    end
  end

  // counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      not_free_r <= '0;
      mapped_r   <= '0;
    end else begin
      if (state_r == E_COMMIT) begin
        mapped_r[host] <= mapped_r[host] + 1'b1;
        if (cmd_r.opcode == OP_ADD_EXTENT) not_free_r <= not_free_r + 1'b1;
      end
      if ((state_r == E_FINISH) && done_owner) begin
        mapped_r[done_host] <= mapped_r[done_host] - 1'b1;
        if (done_free) not_free_r <= not_free_r - 1'b1;
      end
      if (state_r == E_FINISH_WRITE) mapped_r[done_host] <= mapped_r[done_host] - 1'b1;
    end
  end

  // window bases
  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      win_enable_host[w]   = win_r[host][w].enable;
      win_size_host[w]     = win_r[host][w].size;
      win_ways3_host[w]    = win_r[host][w].ways3;
      win_ways_log_host[w] = win_r[host][w].ways_log;
      win_gran_log_host[w] = win_r[host][w].gran_log;
      win_pos_host[w]      = win_r[host][w].pos;
    end
  end

  clm_mgmt_win u_win (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (state_r == E_WIN_START),
      .i_ext_log    (ext_log_r),
      .i_enable     (win_enable_host),
      .i_size       (win_size_host),
      .i_ways3      (win_ways3_host),
      .i_ways_log   (win_ways_log_host),
      .i_gran_log   (win_gran_log_host),
      .i_pos        (win_pos_host),
      .o_busy       (win_busy),
      .o_lbase_valid(lbase_valid),
      .o_lbase_index(lbase_index),
      .o_lbase      (lbase)
  );

  // forward map port
  always_comb begin
    o_upd_valid = 1'b0;
    o_upd_write = 1'b0;
    o_upd_flip  = 1'b0;
    o_upd_host  = host_field;
    o_upd_lx    = lx_field;
    o_upd_entry = '0;
    case (state_r)
      E_FMAP_READ: o_upd_valid = 1'b1;
      E_COMMIT: begin
        o_upd_valid       = 1'b1;
        o_upd_write       = 1'b1;
        o_upd_entry.valid = 1'b1;
        o_upd_entry.rw    = arg0[8];
        o_upd_entry.owner = (cmd_r.opcode == OP_ADD_EXTENT);
        o_upd_entry.dx    = dx_r;
      end

      // cut-off and epoch flip in one write
      E_RELEASE: begin
        o_upd_valid = 1'b1;
        o_upd_write = 1'b1;
        o_upd_flip  = 1'b1;
      end
      default: ;
    endcase
  end

  // ownership port
  always_comb begin
    o_own_valid = 1'b0;
    o_own_write = 1'b0;
    o_own_dx    = dx_r;
    o_own_wdata = own_r;
    case (state_r)
      E_OWN_READ: o_own_valid = 1'b1;
      E_COMMIT: begin
        o_own_valid = 1'b1;
        o_own_write = 1'b1;
        if (cmd_r.opcode == OP_ADD_EXTENT) begin
          o_own_wdata = '{state: OWN_OWNED, owner: host_field, sharers: '0};
        end else begin
          o_own_wdata.sharers = own_r.sharers | host_bit;
        end
      end
      E_RELEASE: begin
        o_own_valid       = fmap_owner_r;
        o_own_write       = 1'b1;
        o_own_wdata.state = OWN_RELEASING;
      end
      E_FINISH: begin
        o_own_valid = done_free || (!done_down && !done_owner);
        o_own_write = done_free;
        o_own_wdata = '{state: OWN_FREE, owner: '0, sharers: '0};
      end
      E_FINISH_WRITE: begin
        o_own_valid         = 1'b1;
        o_own_write         = 1'b1;
        o_own_wdata.sharers = own_r.sharers & ~done_host_bit;
      end
      default:    ;
    endcase
  end

  // maintenance operation
  assign o_op_valid = (state_r == E_RELEASE) || (state_r == E_RELEASE_PUSH) ||
                      (state_r == E_DOWN_PUSH);

  always_comb begin
    o_op.tag  = cmd_r.tag;
    o_op.host = host_field;
    if (cmd_r.opcode == OP_HOST_DOWN) begin
      o_op.kind  = MOP_HOST_DOWN;
      o_op.lx    = '0;
      o_op.dx    = '0;
      o_op.epoch = 1'b0;
    end else begin
      o_op.kind  = fmap_owner_r ? MOP_RELEASE_OWNER : MOP_RELEASE_SHARER;
      o_op.lx    = lx_field;
      o_op.dx    = dx_r;
      o_op.epoch = op_epoch_r;
    end
  end

  // responses and completion records
  assign o_resp_push = (state_r == E_RESP);
  assign o_log_pop   = (state_r == E_CHECK) && (state_nxt == E_LOG_DATA);

  always_comb begin
    o_resp.status = status_r;
    o_resp.tag    = cmd_r.tag;
    o_resp.opcode = cmd_r.opcode;
    o_resp.entry  = '0;
    if ((cmd_r.opcode == OP_READ_LOG) && (status_r == ST_OK)) o_resp.entry = entry_r;
  end

  assign o_comp_push = (state_r == E_FINISH_PUSH);

  always_comb begin
    o_comp.status = done_r.status;
    o_comp.tag    = done_r.op.tag;
    o_comp.host   = done_r.op.host;
    if (done_down) begin
      o_comp.opcode = OP_HOST_DOWN;
      o_comp.dx     = '0;
      o_comp.lx     = '0;
    end else begin
      o_comp.opcode = OP_RELEASE_EXTENT;
      o_comp.dx     = done_r.op.dx;
      o_comp.lx     = done_r.op.lx;
    end
  end

  // outputs
  assign o_ext_log     = ext_log_r;
  assign o_chan        = chan_r;
  assign o_win         = win_r;
  assign o_qos         = qos_r;
  assign o_levels      = levels_r;
  assign o_zero_share  = zero_share_r;
  assign o_stop        = stop_r;
  assign o_restart     = restart_r;
  assign o_engine_busy = (i_host_pending != '0) || i_done_valid;

`ifndef SYNTHESIS
  // the engine takes a host-down at once and a release while its queue has room
  logic op_take;

  assign op_take = (state_r == E_DOWN_PUSH) || i_op_ready;

  initial begin
    if ((1 << OWN_LOG) != OWN_ENTRIES)
      $fatal(1, "clm_mgmt_exec: OWN_ENTRIES must be a power of two");
    if (NUM_HOSTS > MAX_HOSTS) $fatal(1, "clm_mgmt_exec: NUM_HOSTS above MAX_HOSTS");
  end

  a_op_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_op_valid && !op_take) |=> (o_op_valid && $stable(
      o_op
  )));
  a_done_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> i_init_done);
  a_release_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == E_RELEASE) |-> (o_op.kind != MOP_HOST_DOWN));
  a_no_update_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_upd_valid || o_own_valid) |-> i_init_done);
  a_restart_while_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_restart & ~o_stop) == '0);
  a_restart_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_restart));
  a_resp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_resp_push |-> !i_resp_full);
  a_comp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_comp_push |-> !i_comp_full);
  a_log_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_log_pop |-> (i_log_count != '0));
  a_not_free_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == E_FINISH) && done_free) |-> (not_free_r != '0));
  a_mapped_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (((state_r == E_FINISH) && done_owner) || (state_r == E_FINISH_WRITE)) |->
      (mapped_r[done_host] != '0));
  a_mapped_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == E_COMMIT) |-> (mapped_r[host] < MAP_CNT_W'(FMAP_ENTRIES)));
  a_done_host_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_take |-> (32'(i_done.op.host) < NUM_HOSTS));

  // host-down stops the port the cycle after its check
  a_down_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == E_CHECK) && (state_nxt == E_DOWN_PUSH) |=> o_stop[host]);

  // Cycles from taking a command or a finished operation to the next idle cycle. Cycles spent
  // waiting on the engine are left out, because the block's engine takes every operation at once.
  localparam int CMD_CYCLES_MAX = 13;
  localparam int WIN_CYCLES_MAX = 133;

  int   busy_cycles_r;
  logic window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == E_IDLE)) begin
      busy_cycles_r <= 1;
      window_r      <= 1'b0;
    end else begin
      if (!o_op_valid || op_take) busy_cycles_r <= busy_cycles_r + 1;
      if (state_r == E_WIN_START) window_r <= 1'b1;
    end
  end

  a_command_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != E_IDLE) && (state_nxt == E_IDLE) |->
      (busy_cycles_r < (window_r ? WIN_CYCLES_MAX : CMD_CYCLES_MAX)))
  else $error("clm_mgmt_exec: command held the executor for %0d cycles", busy_cycles_r + 1);
`endif

endmodule
