module clm_mgmt_bench
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 8,
    parameter int DEV_AW = 42,
    parameter int FMAP_ENTRIES = 2048,
    parameter int OWN_ENTRIES = 16384,
    parameter int SEED = 1,
    parameter int RANDOM_STEPS = 3000,
    parameter bit EARLY_RETIRE = 1'b0,
    parameter string NAME = "large"
) (
    output bit o_done,
    output int o_errors
);

  localparam int SOURCES = NUM_HOSTS + 2 * NUM_PORTS;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int POLL_LIMIT = 20_000;
  localparam int LOG_DEPTH = 64;
  localparam int QUEUE_DEPTH = 8;
  localparam int ENGINE_QUEUE = 4;
  localparam int PORTS_LOG = $clog2(NUM_PORTS);

  // register map
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_BUILD = 12'h004;
  localparam logic [11:0] R_STATUS = 12'h008;
  localparam logic [11:0] R_LOST = 12'h00C;
  localparam logic [11:0] R_INT_STATUS = 12'h010;
  localparam logic [11:0] R_INT_ENABLE = 12'h014;
  localparam logic [11:0] R_ARG0 = 12'h020;
  localparam logic [11:0] R_ARG1 = 12'h024;
  localparam logic [11:0] R_ARG2 = 12'h028;
  localparam logic [11:0] R_ARG3 = 12'h02C;
  localparam logic [11:0] R_CMD = 12'h030;
  localparam logic [11:0] R_RESP = 12'h040;
  localparam logic [11:0] R_RESP_DATA0 = 12'h044;
  localparam logic [11:0] R_RESP_DATA1 = 12'h048;
  localparam logic [11:0] R_RESP_DATA2 = 12'h04C;
  localparam logic [11:0] R_RESP_DATA3 = 12'h050;
  localparam logic [11:0] R_RESP_POP = 12'h054;
  localparam logic [11:0] R_COMP = 12'h060;
  localparam logic [11:0] R_COMP_DATA = 12'h064;
  localparam logic [11:0] R_COMP_POP = 12'h068;

  // opcodes
  localparam int C_SET_EXTENT_SIZE = 'h01;
  localparam int C_SET_CHANNEL = 'h02;
  localparam int C_SET_WINDOW = 'h03;
  localparam int C_ADD_EXTENT = 'h04;
  localparam int C_SHARE_EXTENT = 'h05;
  localparam int C_RELEASE_EXTENT = 'h06;
  localparam int C_SET_QOS = 'h07;
  localparam int C_SET_ZERO_SHARE = 'h08;
  localparam int C_SET_LOAD_LEVELS = 'h09;
  localparam int C_HOST_DOWN = 'h0A;
  localparam int C_HOST_UP = 'h0B;
  localparam int C_READ_LOG = 'h0C;

  // status codes
  localparam int S_OK = 0;
  localparam int S_BAD_OPCODE = 1;
  localparam int S_BAD_ARG = 2;
  localparam int S_BUSY = 3;
  localparam int S_NOT_EMPTY = 4;
  localparam int S_NOT_FREE = 5;
  localparam int S_NOT_MAPPED = 6;
  localparam int S_HAS_SHARERS = 7;
  localparam int S_ALREADY = 8;
  localparam int S_LOG_EMPTY = 9;
  localparam int S_ZERO_FAIL = 10;
  localparam int S_NOT_OWNED = 12;

  // interrupt bits
  localparam int I_COMP = 0;
  localparam int I_LOG = 1;
  localparam int I_LOST = 2;
  localparam int I_CMD_OVF = 3;
  localparam int I_RESP = 4;

  // ownership states of the model
  localparam int O_FREE = 0;
  localparam int O_OWNED = 1;
  localparam int O_RELEASING = 2;

  // operation kinds of the model
  localparam int K_SHARER = 0;
  localparam int K_OWNER = 1;
  localparam int K_DOWN = 2;

  typedef struct {
    int num;
    int kind;
    int host;
    int lx;
    int dx;
    bit epoch;
    int tag;
  } model_op_t;

  typedef struct {
    int        opcode;
    int        tag;
    int        status;
    bit [31:0] data[4];
  } model_resp_t;

  typedef struct {
    int opcode;
    int tag;
    int status;
    int host;
    int dx;
    int lx;
  } model_comp_t;

  typedef struct {
    int        opcode;
    bit [31:0] arg0;
    bit [31:0] arg2;
  } model_cmd_t;

  typedef struct {
    int num;
    int status;
  } model_done_t;

  typedef struct {
    int   num;
    mop_t op;
    int   slot;
  } engine_op_t;

  typedef struct {
    log_evt_t  evt;
    bit [31:0] stamp;
  } model_entry_t;

  // design ports
  bit                                       clk;
  logic                                     rst_n;
  logic                                     psel;
  logic                                     penable;
  logic                                     pwrite;
  logic        [   APB_AW-1:0]              paddr;
  logic        [   APB_DW-1:0]              pwdata;
  logic        [   APB_DW-1:0]              prdata;
  logic                                     pready;
  logic                                     pslverr;
  logic                                     irq;
  logic        [EXT_LOG_W-1:0]              ext_log;
  chan_cfg_t                                chan;
  win_cfg_t    [NUM_HOSTS-1:0][WINDOWS-1:0] win;
  qos_cfg_t    [NUM_HOSTS-1:0]              qos;
  level_cfg_t                               levels;
  logic        [  SHARE_W-1:0]              zero_share;
  logic        [NUM_HOSTS-1:0]              stop;
  logic        [NUM_HOSTS-1:0]              restart;
  logic                                     init_done;
  logic        [NUM_HOSTS-1:0]              epoch;
  logic                                     upd_valid;
  logic                                     upd_write;
  logic                                     upd_flip;
  logic        [   HOST_W-1:0]              upd_host;
  logic        [     LX_W-1:0]              upd_lx;
  fmap_entry_t                              upd_entry;
  fmap_entry_t                              upd_rdata;
  fmap_entry_t                              upd_rdata_stage;
  fmap_entry_t                              upd_rdata_late;
  logic                                     own_valid;
  logic                                     own_write;
  logic        [     DX_W-1:0]              own_dx;
  own_entry_t                               own_wdata;
  own_entry_t                               own_rdata;
  own_entry_t                               own_rdata_stage;
  logic                                     op_valid;
  mop_t                                     op;
  logic                                     op_ready;
  logic                                     op_take;
  logic                                     done_valid;
  mop_done_t                                done;
  logic                                     done_ready;
  logic        [NUM_HOSTS-1:0]              host_pending;
  logic        [MOP_QUEUE-1:0]              pend_valid;
  logic        [MOP_QUEUE-1:0][   DX_W-1:0] pend_dx;
  logic        [  SOURCES-1:0]              log_valid;
  log_evt_t    [  SOURCES-1:0]              log_evt;

  clm_mgmt #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_PORTS   (NUM_PORTS),
      .DEV_AW      (DEV_AW),
      .FMAP_ENTRIES(FMAP_ENTRIES),
      .OWN_ENTRIES (OWN_ENTRIES)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_irq         (irq),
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

  always #5 clk = !clk;

  int errors;
  assign o_errors = errors;

  function automatic void fail(input string msg);
    errors++;
    $error("%s: %s", NAME, msg);
  endfunction

  // cycles since reset, as the log timestamps count them
  longint unsigned cycle;
  longint unsigned total_cycles;

  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    if (!o_done && (total_cycles > longint'(WATCHDOG_CYCLES))) begin
      $fatal(1, "%s: watchdog expired after %0d cycles", NAME, WATCHDOG_CYCLES);
    end
  end

  // extent map model: one-cycle reads, writes at the clock edge
  fmap_entry_t                  em_fmap               [  NUM_HOSTS] [FMAP_ENTRIES];
  own_entry_t                   em_own                [OWN_ENTRIES];
  bit                           em_epoch              [  NUM_HOSTS];
  int                           em_flips              [  NUM_HOSTS];
  int                           init_delay;
  int                           init_count;
  bit                           em_cleared;

  // maintenance engine model
  engine_op_t                   engine_ops            [          $];
  model_done_t                  engine_dones          [          $];
  int                           engine_accepted;
  int                           engine_release_count;
  int                           engine_releases_pushed[  NUM_HOSTS];
  int                           engine_hold_cycles;
  int                           engine_valid_cycles;
  int                           engine_current;
  bit                           engine_early_retire;
  int                           comp_reserved;
  int                           done_handshakes;
  bit                           op_stall_prev;
  mop_t                         op_prev;

  // log model
  bit                           lm_held               [    SOURCES];
  log_evt_t                     lm_evt                [    SOURCES];
  bit           [         31:0] lm_stamp              [    SOURCES];
  longint                       lm_order              [    SOURCES];
  model_entry_t                 lm_log                [          $];
  longint                       lm_lost;
  longint                       lost_total;

  // host stop checks
  logic         [NUM_HOSTS-1:0] restart_prev;
  int                           restarts_seen         [  NUM_HOSTS];

  // the engine's ready is room for a release, whatever is offered; a host-down is taken at once
  assign op_ready = (engine_release_count < ENGINE_QUEUE) &&
                    (!op_valid || (engine_valid_cycles >= engine_hold_cycles));
  assign op_take = op_valid && ((op.kind == MOP_HOST_DOWN) || op_ready);

  function automatic bit is_release(input mop_t o);
    return (o.kind == MOP_RELEASE_OWNER) || (o.kind == MOP_RELEASE_SHARER);
  endfunction

  // expected operation pushes, filled by the reference model
  model_op_t exp_ops[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      init_count = 0;
      init_done <= 1'b0;
      epoch <= '0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        em_epoch[h] = 1'b0;
        em_flips[h] = 0;
        engine_releases_pushed[h] = 0;
        restarts_seen[h] = 0;
      end
      if (!em_cleared) begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          for (int x = 0; x < FMAP_ENTRIES; x++) em_fmap[h][x] = '0;
        end
        for (int d = 0; d < OWN_ENTRIES; d++) em_own[d] = '0;
        em_cleared = 1'b1;
      end
      engine_ops.delete();
      engine_dones.delete();
      engine_accepted = 0;
      engine_release_count = 0;
      engine_valid_cycles = 0;
      comp_reserved = 0;
      done_handshakes = 0;
      done_valid <= 1'b0;
      host_pending <= '0;
      pend_valid <= '0;
      pend_dx <= '0;
      op_stall_prev = 1'b0;
      for (int s = 0; s < SOURCES; s++) lm_held[s] = 1'b0;
      lm_log.delete();
      lm_lost = 0;
      restart_prev <= '0;
    end else begin
      em_cleared = 1'b0;

      // the done handshake does not wait for initialization, which no operation can precede
      if (!init_done && !done_ready) fail("done ready held low during initialization");

      // initialization
      if (!init_done) begin
        if (init_count >= init_delay) init_done <= 1'b1;
        init_count++;
      end

      // forward map port, read data three cycles after the read and random otherwise
      upd_rdata_stage <= fmap_entry_t'(FMAP_ENTRY_W'($urandom));
      upd_rdata_late <= upd_rdata_stage;
      upd_rdata <= upd_rdata_late;
      if (upd_valid) begin
        if (!init_done) fail("forward map access before initialization");
        if ((int'(upd_host) >= NUM_HOSTS) || (int'(upd_lx) >= FMAP_ENTRIES)) begin
          fail($sformatf("forward map access out of range host %0d lx %0d", upd_host, upd_lx));
        end else if (upd_write) begin
          em_fmap[int'(upd_host)][int'(upd_lx)] = upd_entry;
          if (upd_flip) begin
            if (upd_entry.valid) fail("epoch flip with a valid entry");
            em_epoch[int'(upd_host)] = !em_epoch[int'(upd_host)];
            em_flips[int'(upd_host)]++;
          end else if (!upd_entry.valid) begin
            fail("forward map entry invalidated without an epoch flip");
          end
        end else begin
          upd_rdata_stage <= em_fmap[int'(upd_host)][int'(upd_lx)];
        end
      end

      // ownership port, timed like the forward map port
      own_rdata_stage <= own_entry_t'(OWN_ENTRY_W'({$urandom, $urandom}));
      own_rdata <= own_rdata_stage;
      if (own_valid) begin
        if (!init_done) fail("ownership access before initialization");
        if (int'(own_dx) >= OWN_ENTRIES) begin
          fail($sformatf("ownership access out of range dx %0d", own_dx));
        end else if (own_write) begin
          em_own[int'(own_dx)] = own_wdata;
        end else begin
          own_rdata_stage <= em_own[int'(own_dx)];
        end
      end

      for (int h = 0; h < NUM_HOSTS; h++) epoch[h] <= em_epoch[h];

      // operation handshake
      if (op_stall_prev && (!op_valid || (op != op_prev))) begin
        fail("operation valid dropped or changed before ready");
      end
      op_stall_prev = op_valid && !op_take;
      op_prev = op;

      if (op_take) begin
        model_op_t  expected;
        engine_op_t entry;
        bit         used     [MOP_QUEUE];
        if (exp_ops.size() == 0) begin
          fail($sformatf("unexpected operation kind %0d host %0d", op.kind, op.host));
        end else begin
          expected = exp_ops.pop_front();
          if ((int'(op.kind) != expected.kind) || (int'(op.host) != expected.host) ||
              (int'(op.tag) != expected.tag)) begin
            fail($sformatf(
                 "operation kind %0d host %0d tag %0d, expected %0d %0d %0d",
                 op.kind,
                 op.host,
                 op.tag,
                 expected.kind,
                 expected.host,
                 expected.tag
                 ));
          end
          if (is_release(
                  op
              ) && ((int'(op.lx) != expected.lx) || (int'(op.dx) != expected.dx) ||
                    (op.epoch != expected.epoch))) begin
            fail($sformatf(
                 "release lx %0d dx %0d epoch %0d, expected %0d %0d %0d",
                 op.lx,
                 op.dx,
                 op.epoch,
                 expected.lx,
                 expected.dx,
                 expected.epoch
                 ));
          end
        end
        if (op.kind == MOP_HOST_DOWN) begin
          if (!stop[int'(op.host)]) fail("host-down operation pushed before the host was stopped");
        end else begin
          engine_releases_pushed[int'(op.host)]++;
          if (em_flips[int'(op.host)] != engine_releases_pushed[int'(op.host)]) begin
            fail("release pushed before its cut-off and epoch flip");
          end
          if (em_fmap[int'(op.host)][int'(op.lx)].valid)
            fail("release pushed with its entry still valid");
          if ((op.kind == MOP_RELEASE_OWNER) && (em_own[int'(op.dx)].state != OWN_RELEASING)) begin
            fail("owner release pushed before its ownership entry was RELEASING");
          end
        end
        for (int s = 0; s < MOP_QUEUE; s++) used[s] = 1'b0;
        foreach (engine_ops[i]) if (engine_ops[i].slot >= 0) used[engine_ops[i].slot] = 1'b1;
        entry.num  = engine_accepted++;
        entry.op   = op;
        entry.slot = -1;
        if (is_release(op)) begin
          int start;
          start = $urandom_range(0, MOP_QUEUE - 1);
          for (int s = 0; s < MOP_QUEUE; s++) begin
            if ((entry.slot < 0) && !used[(start+s)%MOP_QUEUE])
              entry.slot = (start + s) % MOP_QUEUE;
          end
          if (entry.slot < 0) fail("release accepted with the engine queue full");
        end
        engine_ops.push_back(entry);
      end

      if (op_valid && !op_take) engine_valid_cycles++;
      else engine_valid_cycles = 0;

      // finished operations
      if (done_valid && done_ready) begin
        if (comp_reserved >= QUEUE_DEPTH) fail("done taken while the completion fifo was full");
        comp_reserved++;
        done_handshakes++;
        foreach (engine_ops[i]) begin
          if (engine_ops[i].num == engine_current) begin
            engine_ops.delete(i);
            break;
          end
        end
        void'(engine_dones.pop_front());
        done_valid <= 1'b0;
      end else if (!done_valid && (engine_dones.size() > 0)) begin
        bit found;
        found = 1'b0;
        foreach (engine_ops[i]) begin
          if (!found && (engine_ops[i].num == engine_dones[0].num)) begin
            found = 1'b1;
            engine_current = engine_ops[i].num;
            done.op <= engine_ops[i].op;
            done.status <= status_e'(engine_dones[0].status);
            done_valid <= 1'b1;
          end
        end
        if (!found) fail("testbench: finished operation not found in the engine");

        // an engine may retire the operation as soon as it offers the done
        if (found && engine_early_retire) begin
          foreach (engine_ops[i]) begin
            if (engine_ops[i].num == engine_current) begin
              engine_ops.delete(i);
              break;
            end
          end
        end
      end

      begin
        logic [NUM_HOSTS-1:0] pending;
        logic [MOP_QUEUE-1:0] valid;
        logic [MOP_QUEUE-1:0][DX_W-1:0] dxs;
        pending = '0;
        valid = '0;
        dxs = '0;
        engine_release_count = 0;
        foreach (engine_ops[i]) begin
          pending[int'(engine_ops[i].op.host)] = 1'b1;
          if (engine_ops[i].slot >= 0) begin
            valid[engine_ops[i].slot] = 1'b1;
            dxs[engine_ops[i].slot]   = engine_ops[i].op.dx;
            engine_release_count++;
          end
        end
        host_pending <= pending;
        pend_valid <= valid;
        pend_dx <= dxs;
      end

      // log model: the oldest held event leaves unless the log is full, then new events are taken
      begin
        int oldest;
        oldest = -1;
        for (int s = 0; s < SOURCES; s++) begin
          if (lm_held[s] && ((oldest < 0) || (lm_order[s] < lm_order[oldest]))) oldest = s;
        end
        if ((oldest >= 0) && (lm_log.size() < LOG_DEPTH)) begin
          model_entry_t e;
          e.evt   = lm_evt[oldest];
          e.stamp = lm_stamp[oldest];
          lm_log.push_back(e);
          lm_held[oldest] = 1'b0;
        end
        for (int s = 0; s < SOURCES; s++) begin
          if (log_valid[s]) begin
            if (lm_held[s]) begin
              lm_lost++;
              lost_total++;
            end else begin
              lm_held[s]  = 1'b1;
              lm_evt[s]   = log_evt[s];
              lm_stamp[s] = 32'(cycle);
              lm_order[s] = longint'(cycle) * SOURCES + longint'(s);
            end
          end
        end
      end

      // stop and restart
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (restart[h] && !stop[h]) fail($sformatf("restart of host %0d while not stopped", h));
        if (restart_prev[h] && (restart[h] || stop[h])) begin
          fail($sformatf("host %0d: restart longer than a cycle or stop held after it", h));
        end
        if (restart[h]) restarts_seen[h]++;
      end
      restart_prev <= restart;
    end
  end

  // reference model state
  bit                 ref_fvalid     [  NUM_HOSTS] [FMAP_ENTRIES];
  bit                 ref_frw        [  NUM_HOSTS] [FMAP_ENTRIES];
  bit                 ref_fowner     [  NUM_HOSTS] [FMAP_ENTRIES];
  int                 ref_fdx        [  NUM_HOSTS] [FMAP_ENTRIES];
  int                 ref_ostate     [OWN_ENTRIES];
  int                 ref_oowner     [OWN_ENTRIES];
  bit          [15:0] ref_osharers   [OWN_ENTRIES];
  bit                 ref_epoch      [  NUM_HOSTS];
  bit                 ref_stop       [  NUM_HOSTS];
  int                 ref_restarts   [  NUM_HOSTS];
  model_op_t          ref_ops        [          $];
  int                 ref_op_count;
  int                 ref_ext_log;
  int                 ref_ports_log;
  int                 ref_chan_gran;
  bit                 ref_fold;
  bit                 ref_wen        [  NUM_HOSTS] [     WINDOWS];
  int                 ref_wbase      [  NUM_HOSTS] [     WINDOWS];
  int                 ref_wsize      [  NUM_HOSTS] [     WINDOWS];
  int                 ref_wways      [  NUM_HOSTS] [     WINDOWS];
  int                 ref_wgran      [  NUM_HOSTS] [     WINDOWS];
  int                 ref_wpos       [  NUM_HOSTS] [     WINDOWS];
  longint             ref_lbase      [  NUM_HOSTS] [     WINDOWS];
  int                 ref_weight     [  NUM_HOSTS];
  int                 ref_cap        [  NUM_HOSTS];
  int                 ref_quota      [  NUM_HOSTS];
  int                 ref_level      [          3];
  int                 ref_zero_share;
  bit                 ref_ovf_flag;
  bit                 ref_lost_flag;
  longint             ref_lost_seen;
  int                 ref_int_enable;

  model_resp_t        exp_resp       [          $];
  model_comp_t        exp_comp       [          $];
  model_cmd_t         unanswered     [          $];
  model_op_t          inflight       [          $];
  int                 next_tag;
  int                 comp_pops;
  int                 status_seen    [         16] [          16];
  int                 finishes_seen  [         16];
  bit                 auto_drain;

  function automatic void ref_reset();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int x = 0; x < FMAP_ENTRIES; x++) begin
        ref_fvalid[h][x] = 1'b0;
        ref_frw[h][x]    = 1'b0;
        ref_fowner[h][x] = 1'b0;
        ref_fdx[h][x]    = 0;
      end
      ref_epoch[h]    = 1'b0;
      ref_stop[h]     = 1'b0;
      ref_restarts[h] = 0;
      ref_weight[h]   = 1;
      ref_cap[h]      = 0;
      ref_quota[h]    = 64;
      for (int w = 0; w < WINDOWS; w++) begin
        ref_wen[h][w]   = 1'b0;
        ref_lbase[h][w] = 0;
      end
    end
    for (int d = 0; d < OWN_ENTRIES; d++) begin
      ref_ostate[d]   = O_FREE;
      ref_oowner[d]   = 0;
      ref_osharers[d] = '0;
    end
    ref_ops.delete();
    ref_op_count   = 0;
    ref_ext_log    = 16;
    ref_ports_log  = PORTS_LOG;
    ref_chan_gran  = 8;
    ref_fold       = 1'b0;
    ref_level[0]   = 32;
    ref_level[1]   = 64;
    ref_level[2]   = 96;
    ref_zero_share = 32;
    ref_ovf_flag   = 1'b0;
    ref_lost_flag  = 1'b0;
    ref_lost_seen  = 0;
    ref_int_enable = 0;
    exp_resp.delete();
    exp_comp.delete();
    exp_ops.delete();
    unanswered.delete();
    inflight.delete();
    comp_pops = 0;
  endfunction

  function automatic bit ref_host_pending(input int h);
    foreach (ref_ops[i]) if (ref_ops[i].host == h) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit ref_dx_pending(input int dx);
    foreach (ref_ops[i]) if ((ref_ops[i].kind != K_DOWN) && (ref_ops[i].dx == dx)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int ref_releases();
    int n;
    n = 0;
    foreach (ref_ops[i]) if (ref_ops[i].kind != K_DOWN) n++;
    return n;
  endfunction

  function automatic bit ref_any_not_free();
    for (int d = 0; d < OWN_ENTRIES; d++) if (ref_ostate[d] != O_FREE) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit ref_any_window();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int w = 0; w < WINDOWS; w++) if (ref_wen[h][w]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit ref_host_maps(input int h);
    for (int x = 0; x < FMAP_ENTRIES; x++) if (ref_fvalid[h][x]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic longint dx_limit();
    longint by_size;
    by_size = longint'(1) << (DEV_AW - ref_ext_log);
    return (by_size < longint'(OWN_ENTRIES)) ? by_size : longint'(OWN_ENTRIES);
  endfunction

  function automatic bit ways_legal(input int ways);
    return (ways == 1) || (ways == 2) || (ways == 3) || (ways == 4) || (ways == 6) ||
           (ways == 8) || (ways == 12) || (ways == 16);
  endfunction

  // logical bases straight from the share formula of the address translation
  function automatic void ref_bases(input int h);
    longint acc;
    acc = 0;
    for (int w = 0; w < WINDOWS; w++) begin
      ref_lbase[h][w] = (acc >> 16) & ((longint'(1) << LBASE_W) - 1);
      if (ref_wen[h][w]) begin
        longint s, g, t, f, r, x, share, e;
        s = longint'(ref_wsize[h][w]) << 28;
        g = longint'(1) << ref_wgran[h][w];
        t = ref_wways[h][w] * g;
        f = s / t;
        r = s % t;
        x = r - ref_wpos[h][w] * g;
        if (x < 0) x = 0;
        if (x > g) x = g;
        share = f * g + x;
        e = longint'(1) << ref_ext_log;
        acc = acc + ((share + e - 1) / e) * e;
      end
    end
  endfunction

  function automatic bit [31:0] log_word(input model_entry_t e, input int k);
    case (k)
      0: return {8'd0, e.evt.id, 5'd0, e.evt.port, e.evt.host, 2'd0, e.evt.kind};
      1: return e.evt.addr[31:0];
      2: return {12'd0, e.evt.addr[51:32]};
      default: return e.stamp;
    endcase
  endfunction

  // expected status and effects of one command, in queue order
  function automatic int ref_command(input int opcode, input int tag, input bit [31:0] a0,
                                     input bit [31:0] a1, input bit [31:0] a2, input bit [31:0] a3,
                                     output bit [31:0] data[4]);
    int h, lx, dx, st;
    model_op_t o;
    for (int k = 0; k < 4; k++) data[k] = '0;
    h  = int'(a0[3:0]);
    lx = int'(a1[10:0]);
    dx = int'(a2[13:0]);
    st = S_OK;
    case (opcode)
      C_SET_EXTENT_SIZE: begin
        if ((a0[4:0] < 16) || (a0[4:0] > 30)) st = S_BAD_ARG;
        else if (ref_any_not_free() || ref_any_window()) st = S_NOT_EMPTY;
        else ref_ext_log = int'(a0[4:0]);
      end
      C_SET_CHANNEL: begin
        if (((1 << a0[1:0]) > NUM_PORTS) || (a0[7:4] < 8) || (a0[7:4] > 12)) begin
          st = S_BAD_ARG;
        end else if (ref_any_not_free()) begin
          st = S_NOT_EMPTY;
        end else begin
          ref_ports_log = int'(a0[1:0]);
          ref_chan_gran = int'(a0[7:4]);
          ref_fold      = a0[8];
        end
      end
      C_SET_WINDOW: begin
        int w, ways, gran, pos;
        w    = int'(a0[10:8]);
        ways = int'(a3[4:0]);
        gran = int'(a3[11:8]);
        pos  = int'(a3[19:16]);
        if ((h >= NUM_HOSTS) || (a0[16] && ((a2[23:0] == 0) ||
            (int'(a1[23:0]) + int'(a2[23:0]) > (1 << 24)) || !ways_legal(
                ways
            ) || (gran < 8) || (gran > 14) || (pos >= ways)))) begin
          st = S_BAD_ARG;
        end else if (ref_host_pending(h)) begin
          st = S_BUSY;
        end else if (ref_host_maps(h)) begin
          st = S_NOT_EMPTY;
        end else begin
          ref_wen[h][w] = a0[16];
          if (a0[16]) begin
            ref_wbase[h][w] = int'(a1[23:0]);
            ref_wsize[h][w] = int'(a2[23:0]);
            ref_wways[h][w] = ways;
            ref_wgran[h][w] = gran;
            ref_wpos[h][w]  = pos;
          end
          ref_bases(h);
        end
      end
      C_ADD_EXTENT, C_SHARE_EXTENT: begin
        if ((h >= NUM_HOSTS) || (lx >= FMAP_ENTRIES) || (longint'(dx) >= dx_limit())) begin
          st = S_BAD_ARG;
        end else if (ref_host_pending(h) || ref_dx_pending(dx)) begin
          st = S_BUSY;
        end else if (ref_fvalid[h][lx]) begin
          st = S_ALREADY;
        end else if (opcode == C_ADD_EXTENT) begin
          if (ref_ostate[dx] != O_FREE) begin
            st = S_NOT_FREE;
          end else begin
            ref_ostate[dx]   = O_OWNED;
            ref_oowner[dx]   = h;
            ref_osharers[dx] = '0;
            ref_fvalid[h][lx] = 1'b1;
            ref_frw[h][lx]    = a0[8];
            ref_fowner[h][lx] = 1'b1;
            ref_fdx[h][lx]    = dx;
          end
        end else begin
          if (ref_ostate[dx] != O_OWNED) begin
            st = S_NOT_OWNED;
          end else if ((ref_oowner[dx] == h) || ref_osharers[dx][h]) begin
            st = S_ALREADY;
          end else begin
            ref_osharers[dx][h] = 1'b1;
            ref_fvalid[h][lx]   = 1'b1;
            ref_frw[h][lx]      = a0[8];
            ref_fowner[h][lx]   = 1'b0;
            ref_fdx[h][lx]      = dx;
          end
        end
      end
      C_RELEASE_EXTENT: begin
        if ((h >= NUM_HOSTS) || (lx >= FMAP_ENTRIES)) begin
          st = S_BAD_ARG;
        end else if (ref_host_pending(h)) begin
          st = S_BUSY;
        end else if (!ref_fvalid[h][lx]) begin
          st = S_NOT_MAPPED;
        end else if (ref_dx_pending(ref_fdx[h][lx])) begin
          st = S_BUSY;
        end else if (ref_fowner[h][lx] && (ref_osharers[ref_fdx[h][lx]] != 0)) begin
          st = S_HAS_SHARERS;
        end else if (ref_releases() >= ENGINE_QUEUE) begin
          st = S_BUSY;
        end else begin
          o.num   = ref_op_count++;
          o.kind  = ref_fowner[h][lx] ? K_OWNER : K_SHARER;
          o.host  = h;
          o.lx    = lx;
          o.dx    = ref_fdx[h][lx];
          o.epoch = ref_epoch[h];
          o.tag   = tag;
          ref_ops.push_back(o);
          exp_ops.push_back(o);
          if (o.kind == K_OWNER) ref_ostate[o.dx] = O_RELEASING;
          ref_fvalid[h][lx] = 1'b0;
          ref_epoch[h] = !ref_epoch[h];
        end
      end
      C_SET_QOS: begin
        if ((h >= NUM_HOSTS) || (a1[7:0] == 0) || (a3[6:0] < 5) || (a3[6:0] > 64)) begin
          st = S_BAD_ARG;
        end else if (ref_host_pending(h)) begin
          st = S_BUSY;
        end else begin
          ref_weight[h] = int'(a1[7:0]);
          ref_cap[h]    = int'(a2[15:0]);
          ref_quota[h]  = int'(a3[6:0]);
        end
      end
      C_SET_ZERO_SHARE: begin
        if ((a0[8:0] == 0) || (a0[8:0] > 256)) st = S_BAD_ARG;
        else ref_zero_share = int'(a0[8:0]);
      end
      C_SET_LOAD_LEVELS: begin
        if ((a0[9:0] > a1[9:0]) || (a1[9:0] > a2[9:0])) begin
          st = S_BAD_ARG;
        end else begin
          ref_level[0] = int'(a0[9:0]);
          ref_level[1] = int'(a1[9:0]);
          ref_level[2] = int'(a2[9:0]);
        end
      end
      C_HOST_DOWN: begin
        if (h >= NUM_HOSTS) begin
          st = S_BAD_ARG;
        end else if (ref_stop[h]) begin
          st = S_ALREADY;
        end else begin
          ref_stop[h] = 1'b1;
          o.num   = ref_op_count++;
          o.kind  = K_DOWN;
          o.host  = h;
          o.lx    = 0;
          o.dx    = 0;
          o.epoch = 1'b0;
          o.tag   = tag;
          ref_ops.push_back(o);
          exp_ops.push_back(o);
        end
      end
      C_HOST_UP: begin
        if (h >= NUM_HOSTS) begin
          st = S_BAD_ARG;
        end else if (ref_host_pending(h)) begin
          st = S_BUSY;
        end else if (!ref_stop[h]) begin
          st = S_ALREADY;
        end else begin
          ref_stop[h] = 1'b0;
          ref_restarts[h]++;
        end
      end
      C_READ_LOG: begin
        if (lm_log.size() == 0) begin
          st = S_LOG_EMPTY;
        end else begin
          model_entry_t e;
          e = lm_log.pop_front();
          for (int k = 0; k < 4; k++) data[k] = log_word(e, k);
        end
      end
      default: st = S_BAD_OPCODE;
    endcase
    return st;
  endfunction

  // effects of a finished operation, applied when the engine is told to finish it
  function automatic void ref_finish(input int num, input int status);
    model_comp_t c;
    int          idx;
    idx = -1;
    foreach (ref_ops[i]) if (ref_ops[i].num == num) idx = i;
    if (idx < 0) begin
      fail("testbench: finished operation unknown to the reference model");
      return;
    end
    c.tag    = ref_ops[idx].tag;
    c.status = status;
    c.host   = ref_ops[idx].host;
    if (ref_ops[idx].kind == K_DOWN) begin
      c.opcode = C_HOST_DOWN;
      c.dx     = 0;
      c.lx     = 0;
    end else begin
      c.opcode = C_RELEASE_EXTENT;
      c.dx     = ref_ops[idx].dx;
      c.lx     = ref_ops[idx].lx;
      if (ref_ops[idx].kind == K_OWNER) begin
        if (status == S_OK) begin
          ref_ostate[c.dx]   = O_FREE;
          ref_oowner[c.dx]   = 0;
          ref_osharers[c.dx] = '0;
        end
      end else begin
        ref_osharers[c.dx][c.host] = 1'b0;
      end
    end
    exp_comp.push_back(c);
    inflight.push_back(ref_ops[idx]);
    ref_ops.delete(idx);
  endfunction

  // apb master, one driver process that every access goes through
  bit          apb_busy;
  bit          apb_req_write;
  bit          apb_req_now;
  logic [11:0] apb_req_addr;
  logic [31:0] apb_req_wdata;
  logic [31:0] apb_rsp_rdata;
  bit          apb_rsp_slverr;

  initial begin
    apb_busy = 1'b0;
    forever begin
      wait (apb_busy);
      if (!apb_req_now) @(posedge clk);
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= apb_req_write;
      paddr   <= apb_req_addr;
      pwdata  <= apb_req_wdata;
      @(posedge clk);
      penable <= 1'b1;
      @(negedge clk);
      if (pready !== 1'b1) fail("PREADY low");
      apb_rsp_rdata  = prdata;
      apb_rsp_slverr = pslverr;
      @(posedge clk);
      psel    <= 1'b0;
      penable <= 1'b0;
      apb_busy = 1'b0;
    end
  end

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr, input bit now = 0);
    apb_req_write = write;
    apb_req_addr  = addr;
    apb_req_wdata = wdata;
    apb_req_now   = now;
    apb_busy      = 1'b1;
    wait (!apb_busy);
    rdata  = apb_rsp_rdata;
    slverr = apb_rsp_slverr;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata,
                           input bit expect_error = 0);
    logic [31:0] unused;
    bit          slverr;
    apb_access(1'b1, addr, wdata, unused, slverr);
    if (slverr != expect_error) begin
      fail($sformatf("write 0x%03x: PSLVERR %0d, expected %0d", addr, slverr, expect_error));
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata,
                          input bit expect_error = 0);
    bit slverr;
    apb_access(1'b0, addr, '0, rdata, slverr);
    if (slverr != expect_error) begin
      fail($sformatf("read 0x%03x: PSLVERR %0d, expected %0d", addr, slverr, expect_error));
    end
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] v;
    apb_read(addr, v);
    if (v !== value) fail($sformatf("%s: read 0x%08x, expected 0x%08x", what, v, value));
  endtask

  // one command through the mailbox, run by one service process
  bit        issue_busy;
  int        issue_opcode;
  int        issue_want;
  bit [31:0] issue_arg    [4];

  task automatic issue(input int opcode, input bit [31:0] a0, input bit [31:0] a1,
                       input bit [31:0] a2, input bit [31:0] a3, input int want = -1);
    issue_opcode = opcode;
    issue_arg[0] = a0;
    issue_arg[1] = a1;
    issue_arg[2] = a2;
    issue_arg[3] = a3;
    issue_want   = want;
    issue_busy   = 1'b1;
    wait (!issue_busy);
  endtask

  initial begin
    issue_busy = 1'b0;
    forever begin
      wait (issue_busy);
      issue_body(issue_opcode, issue_arg[0], issue_arg[1], issue_arg[2], issue_arg[3], issue_want);
      issue_busy = 1'b0;
    end
  end

  task automatic issue_body(input int opcode, input bit [31:0] a0, input bit [31:0] a1,
                            input bit [31:0] a2, input bit [31:0] a3, input int want);
    model_resp_t r;
    model_cmd_t  c;
    int          tag;
    tag = next_tag;
    next_tag = (next_tag + 1) % 256;
    if (auto_drain) begin
      int polls;
      bit got;
      polls = 0;
      while ((unanswered.size() >= QUEUE_DEPTH) && (polls < POLL_LIMIT)) begin
        take_response(got);
        polls++;
      end
    end
    apb_write(R_ARG0, a0);
    apb_write(R_ARG1, a1);
    apb_write(R_ARG2, a2);
    apb_write(R_ARG3, a3);
    apb_write(R_CMD, {16'd0, 8'(tag), 8'(opcode)});
    r.opcode = opcode;
    r.tag    = tag;
    r.status = ref_command(opcode, tag, a0, a1, a2, a3, r.data);
    if ((want >= 0) && (r.status != want)) begin
      fail($sformatf(
           "testbench: opcode %0d predicted status %0d, the case wants %0d", opcode, r.status, want
           ));
    end
    exp_resp.push_back(r);
    status_seen[(opcode<=C_READ_LOG)?opcode : 0][r.status]++;
    c.opcode = opcode;
    c.arg0   = a0;
    c.arg2   = a2;
    unanswered.push_back(c);
  endtask

  // reads the oldest response if there is one
  task automatic take_response(output bit got);
    logic [31:0] v;
    logic [31:0] d;
    model_resp_t r;
    apb_read(R_RESP, v);
    got = v[0];
    if (!got) return;
    if (exp_resp.size() == 0) begin
      fail($sformatf("unexpected response 0x%08x", v));
      apb_write(R_RESP_POP, '0);
      return;
    end
    r = exp_resp.pop_front();
    void'(unanswered.pop_front());
    if ((int'(v[7:4]) != r.status) || (int'(v[15:8]) != r.tag) || (int'(v[23:16]) != r.opcode) ||
        (v[31:24] != 0) || (v[3:1] != 0)) begin
      fail($sformatf(
           "response 0x%08x: expected status %0d tag %0d opcode %0d", v, r.status, r.tag, r.opcode
           ));
    end
    for (int k = 0; k < 4; k++) begin
      apb_read(R_RESP_DATA0 + 12'(4 * k), d);
      if (d !== r.data[k]) begin
        fail($sformatf(
             "RESP_DATA%0d 0x%08x, expected 0x%08x (opcode %0d)", k, d, r.data[k], r.opcode));
      end
    end
    apb_write(R_RESP_POP, '0);
  endtask

  task automatic take_completion(output bit got);
    logic [31:0] v;
    logic [31:0] d;
    model_comp_t c;
    apb_read(R_COMP, v);
    got = v[0];
    if (!got) return;
    apb_read(R_COMP_DATA, d);
    if (exp_comp.size() == 0) begin
      fail($sformatf("unexpected completion record 0x%08x", v));
    end else begin
      c = exp_comp.pop_front();
      if ((int'(v[7:4]) != c.status) || (int'(v[15:8]) != c.tag) ||
          (int'(v[23:16]) != c.opcode) || (int'(v[27:24]) != c.host) || (v[31:28] != 0) ||
          (v[3:1] != 0)) begin
        fail($sformatf(
             "completion 0x%08x: expected status %0d tag %0d opcode %0d host %0d",
             v,
             c.status,
             c.tag,
             c.opcode,
             c.host
             ));
      end
      if ((int'(d[13:0]) != c.dx) || (int'(d[26:16]) != c.lx) || (d[15:14] != 0) ||
          (d[31:27] != 0)) begin
        fail($sformatf("COMP_DATA 0x%08x: expected dx %0d lx %0d", d, c.dx, c.lx));
      end
      void'(inflight.pop_front());
    end
    apb_write(R_COMP_POP, '0);
    comp_reserved--;
    comp_pops++;
  endtask

  task automatic drain_responses();
    bit got;
    int polls;
    polls = 0;
    while (exp_resp.size() > 0) begin
      take_response(got);
      if (!got && (++polls > POLL_LIMIT)) begin
        fail($sformatf("%0d responses never came", exp_resp.size()));
        exp_resp.delete();
        unanswered.delete();
      end
    end
  endtask

  task automatic drain_completions();
    bit got;
    int polls;
    polls = 0;
    while (exp_comp.size() > 0) begin
      take_completion(got);
      if (!got && (++polls > POLL_LIMIT)) begin
        fail($sformatf("%0d completion records never came", exp_comp.size()));
        exp_comp.delete();
        inflight.delete();
      end
    end
  endtask

  // tell the engine model to finish an operation
  task automatic finish_op(input int num, input int status);
    model_done_t d;
    finishes_seen[status]++;
    ref_finish(num, status);
    d.num    = num;
    d.status = status;
    engine_dones.push_back(d);
  endtask

  function automatic int oldest_ref_op(input int kind);
    foreach (ref_ops[i]) if ((kind < 0) || (ref_ops[i].kind == kind)) return ref_ops[i].num;
    return -1;
  endfunction

  function automatic bit accepted(input int num);
    foreach (engine_ops[i]) if (engine_ops[i].num == num) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_accepted(input int num);
    int polls;
    polls = 0;
    while (!accepted(
        num
    )) begin
      @(posedge clk);
      if (++polls > POLL_LIMIT) begin
        fail($sformatf("operation %0d never reached the engine", num));
        return;
      end
    end
  endtask

  // compares everything the design shows against the reference model
  task automatic check_state(input string where);
    logic [31:0] want;
    if (exp_ops.size() != 0)
      fail($sformatf("%s: %0d operations never pushed", where, exp_ops.size()));
    if (ext_log != EXT_LOG_W'(ref_ext_log)) fail($sformatf("%s: extent size", where));
    if ((chan.ports_log != 2'(ref_ports_log)) || (chan.gran_log != 4'(ref_chan_gran)) ||
        (chan.fold != ref_fold)) begin
      fail($sformatf("%s: channel interleave", where));
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int w = 0; w < WINDOWS; w++) begin
        if (win[h][w].enable != ref_wen[h][w]) begin
          fail($sformatf("%s: window %0d.%0d enable", where, h, w));
        end else if (ref_wen[h][w]) begin
          if ((int'(win[h][w].base) != ref_wbase[h][w]) ||
              (int'(win[h][w].size) != ref_wsize[h][w]) ||
              (int'(ways_count(
                  win[h][w].ways3, win[h][w].ways_log
              )) != ref_wways[h][w]) || (int'(win[h][w].gran_log) != ref_wgran[h][w]) ||
                  (int'(win[h][w].pos) != ref_wpos[h][w])) begin
            fail($sformatf("%s: window %0d.%0d fields", where, h, w));
          end
          if (longint'(win[h][w].lbase) != ref_lbase[h][w]) begin
            fail($sformatf(
                 "%s: window %0d.%0d logical base 0x%0x, expected 0x%0x",
                 where,
                 h,
                 w,
                 win[h][w].lbase,
                 ref_lbase[h][w]
                 ));
          end
        end
      end
      if ((int'(qos[h].weight) != ref_weight[h]) || (int'(qos[h].cap) != ref_cap[h]) ||
          (int'(qos[h].quota) != ref_quota[h])) begin
        fail($sformatf("%s: qos of host %0d", where, h));
      end
      if (stop[h] != ref_stop[h]) fail($sformatf("%s: stop of host %0d", where, h));
      if (restarts_seen[h] != ref_restarts[h])
        fail($sformatf("%s: restarts of host %0d", where, h));
      if (em_epoch[h] != ref_epoch[h]) fail($sformatf("%s: epoch of host %0d", where, h));
      for (int x = 0; x < FMAP_ENTRIES; x++) begin
        if ((em_fmap[h][x].valid != ref_fvalid[h][x]) || (ref_fvalid[h][x] &&
            ((em_fmap[h][x].rw != ref_frw[h][x]) || (em_fmap[h][x].owner != ref_fowner[h][x]) ||
             (int'(em_fmap[h][x].dx) != ref_fdx[h][x])))) begin
          fail($sformatf("%s: forward map entry %0d.%0d", where, h, x));
        end
      end
    end
    for (int d = 0; d < OWN_ENTRIES; d++) begin
      if ((int'(em_own[d].state) != ref_ostate[d]) || ((ref_ostate[d] != O_FREE) &&
          ((int'(em_own[d].owner) != ref_oowner[d]) || (em_own[d].sharers != ref_osharers[d])))) begin
        fail($sformatf(
             "%s: ownership entry %0d state %0d owner %0d sharers 0x%0x",
             where,
             d,
             em_own[d].state,
             em_own[d].owner,
             em_own[d].sharers
             ));
      end
    end
    if ((int'(levels.level1) != ref_level[0]) || (int'(levels.level2) != ref_level[1]) ||
        (int'(levels.level3) != ref_level[2])) begin
      fail($sformatf("%s: load levels", where));
    end
    if (int'(zero_share) != ref_zero_share) fail($sformatf("%s: zero-fill share", where));

    // status registers
    if (lm_lost != ref_lost_seen) begin
      ref_lost_flag = 1'b1;
      ref_lost_seen = lm_lost;
    end
    want = 32'd1 | (32'(lm_log.size()) << 16) |
           (((engine_ops.size() != 0) || done_valid) ? 32'h0100_0000 : 32'd0);
    expect_read(R_STATUS, want, {where, ": STATUS"});
    expect_read(R_LOST, 32'(lm_lost), {where, ": LOST"});
    want = 32'(lm_log.size() != 0) << I_LOG;
    want[I_LOST] = ref_lost_flag;
    want[I_CMD_OVF] = ref_ovf_flag;
    expect_read(R_INT_STATUS, want, {where, ": INT_STATUS"});
    @(negedge clk);
    if (irq != |(want[4:0] & 5'(ref_int_enable))) fail($sformatf("%s: interrupt output", where));
  endtask

  bit    sync_busy;
  string sync_where;

  task automatic sync(input string where);
    sync_where = where;
    sync_busy  = 1'b1;
    wait (!sync_busy);
  endtask

  initial begin
    sync_busy = 1'b0;
    forever begin
      wait (sync_busy);
      while (!init_done) @(posedge clk);
      drain_responses();
      drain_completions();
      repeat (8) @(posedge clk);
      check_state(sync_where);
      sync_busy = 1'b0;
    end
  end

  task automatic do_reset(input int delay);
    psel      <= 1'b0;
    penable   <= 1'b0;
    pwrite    <= 1'b0;
    paddr     <= '0;
    pwdata    <= '0;
    log_valid <= '0;
    engine_hold_cycles = 0;
    init_delay = delay;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    ref_reset();
    rst_n <= 1'b1;
  endtask

  // register access rules
  task automatic test_registers();
    logic [31:0] v;
    logic [31:0] args     [4];
    int          undefined[$];

    // an access in the first cycle after reset, before initialization
    begin
      bit slverr;
      apb_access(1'b0, R_STATUS, '0, v, slverr, 1'b1);
      if (slverr || (v != 32'd0)) fail($sformatf("STATUS right after reset 0x%08x", v));
    end
    expect_read(R_ID, 32'h434C_4D01, "ID");
    expect_read(R_BUILD, {8'd0, 8'(DEV_AW), 8'(NUM_PORTS), 8'(NUM_HOSTS)}, "BUILD");
    expect_read(R_LOST, '0, "LOST after reset");
    expect_read(R_INT_STATUS, '0, "INT_STATUS after reset");
    expect_read(R_INT_ENABLE, '0, "INT_ENABLE after reset");
    expect_read(R_RESP, '0, "RESP after reset");
    expect_read(R_COMP, '0, "COMP after reset");

    // read-write registers
    for (int k = 0; k < 4; k++) begin
      args[k] = $urandom;
      apb_write(R_ARG0 + 12'(4 * k), args[k]);
    end
    for (int k = 0; k < 4; k++) expect_read(R_ARG0 + 12'(4 * k), args[k], "ARG read back");
    apb_write(R_INT_ENABLE, 32'hFFFF_FFFF);
    expect_read(R_INT_ENABLE, 32'h1F, "INT_ENABLE keeps five bits");
    apb_write(R_INT_ENABLE, 32'h0);

    // read-only registers refuse writes and keep their value
    begin
      logic [11:0] read_only[11];
      read_only = '{
          R_ID,
          R_BUILD,
          R_STATUS,
          R_LOST,
          R_RESP,
          R_RESP_DATA0,
          R_RESP_DATA1,
          R_RESP_DATA2,
          R_RESP_DATA3,
          R_COMP,
          R_COMP_DATA
      };
      foreach (read_only[i]) begin
        logic [31:0] previous;
        apb_read(read_only[i], previous);
        apb_write(read_only[i], $urandom, 1'b1);
        expect_read(read_only[i], previous, $sformatf("read-only 0x%03x after a write", read_only[i]
                    ));
      end
    end

    // write-only registers read as zero without error, and the reads have no effect
    expect_read(R_CMD, '0, "CMD read");
    expect_read(R_RESP_POP, '0, "RESP_POP read");
    expect_read(R_COMP_POP, '0, "COMP_POP read");
    expect_read(R_STATUS, '0, "STATUS after write-only reads");

    // pops of empty fifos
    apb_write(R_RESP_POP, $urandom);
    apb_write(R_COMP_POP, $urandom);

    // undefined addresses, unaligned ones included
    undefined = '{
        'h018,
        'h01C,
        'h034,
        'h038,
        'h03C,
        'h058,
        'h05C,
        'h06C,
        'h070,
        'h080,
        'h100,
        'hFFC,
        'h001,
        'h002,
        'h003,
        'h021,
        'h031,
        'h041,
        'h055
    };
    repeat (24) begin
      int a;
      a = $urandom_range('h06C, 'hFFF);
      undefined.push_back(a);
    end
    foreach (undefined[i]) begin
      logic [11:0] a;
      a = 12'(undefined[i]);
      apb_read(a, v, 1'b1);
      if (v != 0) fail($sformatf("undefined 0x%03x read 0x%08x", a, v));
      apb_write(a, 32'hFFFF_FFFF, 1'b1);
    end
    for (int k = 0; k < 4; k++)
      expect_read(R_ARG0 + 12'(4 * k), args[k], "ARG after undefined writes");
    expect_read(R_INT_ENABLE, '0, "INT_ENABLE after undefined writes");
    expect_read(R_STATUS, '0, "STATUS after undefined writes");

    // status bits 0, 1 and 4 ignore writes
    apb_write(R_INT_STATUS, 32'hFFFF_FFFF);
    expect_read(R_INT_STATUS, '0, "INT_STATUS after writing ones");
  endtask

  // command queue and response fifo limits
  task automatic test_queues();
    auto_drain = 1'b0;

    // before initialization the queue fills and the ninth command is refused
    for (int k = 0; k < QUEUE_DEPTH; k++) issue(C_SET_ZERO_SHARE, 32'(k + 1), 0, 0, 0, S_OK);
    expect_read(R_STATUS, 32'(QUEUE_DEPTH) << 4, "STATUS with a full command queue");
    apb_write(R_CMD, {16'd0, 8'hEE, 8'(C_SET_ZERO_SHARE)}, 1'b1);
    ref_ovf_flag = 1'b1;
    expect_read(R_INT_STATUS, 32'h08, "CMD_OVF after a refused command");
    apb_write(R_INT_ENABLE, 32'h08);
    ref_int_enable = 'h08;
    @(negedge clk);
    if (!irq) fail("interrupt for CMD_OVF");
    apb_write(R_INT_STATUS, 32'h08);
    ref_ovf_flag = 1'b0;
    expect_read(R_INT_STATUS, 32'h00, "CMD_OVF cleared");
    @(negedge clk);
    if (irq) fail("interrupt after clearing CMD_OVF");
    expect_read(R_RESP, '0, "no response before initialization");
    while (!init_done) @(posedge clk);

    // a full response fifo holds the executor back
    repeat (40) @(posedge clk);
    expect_read(R_STATUS, 32'd1 | (32'(QUEUE_DEPTH) << 8), "STATUS with a full response fifo");
    apb_write(R_INT_ENABLE, 32'(1 << I_RESP));
    ref_int_enable = 1 << I_RESP;
    @(negedge clk);
    if (!irq) fail("interrupt for a waiting response");
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      issue(C_SET_LOAD_LEVELS, 32'(k), 32'(k + 1), 32'(k + 2), 0, S_OK);
    end
    repeat (40) @(posedge clk);
    expect_read(R_STATUS, 32'd1 | (32'(QUEUE_DEPTH) << 4) | (32'(QUEUE_DEPTH) << 8),
                "STATUS with both queues full");
    apb_write(R_CMD, {16'd0, 8'hEF, 8'(C_SET_ZERO_SHARE)}, 1'b1);
    ref_ovf_flag = 1'b1;
    drain_responses();
    @(negedge clk);
    if (irq) fail("interrupt with no response left");
    apb_write(R_INT_STATUS, 32'h08);
    ref_ovf_flag = 1'b0;
    auto_drain   = 1'b1;
    sync("queues");
  endtask

  // every status of every command, in check order
  task automatic test_commands();
    int lim;
    int bad_host;
    int op_num;

    // opcodes
    issue('h00, 0, 0, 0, 0, S_BAD_OPCODE);
    issue('h0D, 0, 0, 0, 0, S_BAD_OPCODE);
    issue('hFF, 0, 0, 0, 0, S_BAD_OPCODE);
    issue(C_READ_LOG, 0, 0, 0, 0, S_LOG_EMPTY);

    // settings
    issue(C_SET_EXTENT_SIZE, 15, 0, 0, 0, S_BAD_ARG);
    issue(C_SET_EXTENT_SIZE, 31, 0, 0, 0, S_BAD_ARG);
    issue(C_SET_EXTENT_SIZE, 32'hFFFF_FFE0 | 20, 0, 0, 0, S_OK);
    issue(C_SET_EXTENT_SIZE, 30, 0, 0, 0, S_OK);
    issue(C_ADD_EXTENT, 1, 5, 32'(1 << (DEV_AW - 30)), 0, S_BAD_ARG);
    issue(C_SHARE_EXTENT, 1, 5, 32'(1 << (DEV_AW - 30)), 0, S_BAD_ARG);
    issue(C_ADD_EXTENT, 1, 5, 32'((1 << (DEV_AW - 30)) - 1), 0, S_OK);
    sync("largest extent");
    issue(C_RELEASE_EXTENT, 1, 5, 0, 0, S_OK);
    sync("largest extent released");
    finish_op(oldest_ref_op(K_OWNER), S_OK);
    sync("largest extent free");
    issue(C_SET_EXTENT_SIZE, 16, 0, 0, 0, S_OK);
    issue(C_SET_CHANNEL, {23'd0, 1'b0, 4'd7, 4'd0}, 0, 0, 0, S_BAD_ARG);
    issue(C_SET_CHANNEL, {23'd0, 1'b0, 4'd13, 4'd0}, 0, 0, 0, S_BAD_ARG);
    issue(C_SET_CHANNEL, {23'd0, 1'b1, 4'd12, 2'd0, 2'(PORTS_LOG)}, 0, 0, 0, S_OK);
    if (PORTS_LOG < 3)
      issue(C_SET_CHANNEL, {23'd0, 1'b0, 4'd8, 2'd0, 2'(PORTS_LOG + 1)}, 0, 0, 0, S_BAD_ARG);
    issue(C_SET_CHANNEL, {23'd0, 1'b0, 4'd9, 4'd0}, 0, 0, 0, S_OK);
    issue(C_SET_ZERO_SHARE, 0, 0, 0, 0, S_BAD_ARG);
    issue(C_SET_ZERO_SHARE, 257, 0, 0, 0, S_BAD_ARG);
    issue(C_SET_ZERO_SHARE, 256, 0, 0, 0, S_OK);
    issue(C_SET_ZERO_SHARE, 1, 0, 0, 0, S_OK);
    issue(C_SET_LOAD_LEVELS, 10, 9, 20, 0, S_BAD_ARG);
    issue(C_SET_LOAD_LEVELS, 10, 20, 19, 0, S_BAD_ARG);
    issue(C_SET_LOAD_LEVELS, 1023, 1023, 1023, 0, S_OK);
    issue(C_SET_LOAD_LEVELS, 0, 500, 1023, 0, S_OK);
    issue(C_SET_QOS, 1, 0, 0, 64, S_BAD_ARG);
    issue(C_SET_QOS, 1, 1, 0, 4, S_BAD_ARG);
    issue(C_SET_QOS, 1, 1, 0, 65, S_BAD_ARG);
    issue(C_SET_QOS, 1, 255, 65535, 5, S_OK);
    issue(C_SET_QOS, 0, 3, 75, 48, S_OK);
    if (NUM_HOSTS < 16) begin
      bad_host = NUM_HOSTS;
      issue(C_SET_QOS, 32'(bad_host), 1, 0, 64, S_BAD_ARG);
      issue(C_SET_WINDOW, 32'(bad_host) | 32'h1_0000, 0, 1, 1, S_BAD_ARG);
      issue(C_ADD_EXTENT, 32'(bad_host), 0, 0, 0, S_BAD_ARG);
      issue(C_SHARE_EXTENT, 32'(bad_host), 0, 0, 0, S_BAD_ARG);
      issue(C_RELEASE_EXTENT, 32'(bad_host), 0, 0, 0, S_BAD_ARG);
      issue(C_HOST_DOWN, 32'(bad_host), 0, 0, 0, S_BAD_ARG);
      issue(C_HOST_UP, 32'(bad_host), 0, 0, 0, S_BAD_ARG);
    end
    sync("settings");

    // window argument checks
    issue(C_SET_WINDOW, 32'h1_0001, 0, 0, 32'h0000_0801, S_BAD_ARG);
    issue(C_SET_WINDOW, 32'h1_0001, 32'hFF_FFFF, 2, 32'h0000_0801, S_BAD_ARG);
    issue(C_SET_WINDOW, 32'h1_0001, 32'hFF_FFFF, 1, 32'h0000_0801, S_OK);
    issue(C_SET_WINDOW, 32'h1_0101, 0, 4, 32'h0000_0805, S_BAD_ARG);
    issue(C_SET_WINDOW, 32'h1_0101, 0, 4, 32'h0000_0800, S_BAD_ARG);
    issue(C_SET_WINDOW, 32'h1_0101, 0, 4, 32'h0000_0703, S_BAD_ARG);
    issue(C_SET_WINDOW, 32'h1_0101, 0, 4, 32'h0000_0F03, S_BAD_ARG);
    issue(C_SET_WINDOW, 32'h1_0101, 0, 4, 32'h0003_0803, S_BAD_ARG);
    issue(C_SET_WINDOW, 32'h1_0101, 0, 4, 32'h000C_0E0C, S_BAD_ARG);
    issue(C_SET_WINDOW, 32'h1_0101, 0, 4, 32'h000B_0E0C, S_OK);
    issue(C_SET_WINDOW, 32'h0_0201, 0, 0, 32'h0000_0005, S_OK);
    issue(C_SET_EXTENT_SIZE, 17, 0, 0, 0, S_NOT_EMPTY);
    issue(C_SET_WINDOW, 32'h0_0001, 0, 0, 0, S_OK);
    issue(C_SET_WINDOW, 32'h0_0101, 0, 0, 0, S_OK);
    issue(C_SET_EXTENT_SIZE, 17, 0, 0, 0, S_OK);
    issue(C_SET_EXTENT_SIZE, 16, 0, 0, 0, S_OK);
    sync("window checks");

    // extents
    lim = int'(dx_limit());
    if (FMAP_ENTRIES < 2048) issue(C_ADD_EXTENT, 32'h100 | 1, 32'(FMAP_ENTRIES), 3, 0, S_BAD_ARG);
    if (lim < 16384) issue(C_ADD_EXTENT, 1, 5, 32'(lim), 0, S_BAD_ARG);
    issue(C_ADD_EXTENT, 32'hFFFF_FE01, 32'hFFFF_F800 | 2, 32'hFFFF_C000 | 3, 0, S_OK);
    issue(C_ADD_EXTENT, 1, 2, 4, 0, S_ALREADY);
    issue(C_ADD_EXTENT, 2, 2, 3, 0, S_NOT_FREE);
    issue(C_ADD_EXTENT, 2, 2, 32'(lim - 1), 0, S_OK);
    issue(C_SET_EXTENT_SIZE, 17, 0, 0, 0, S_NOT_EMPTY);
    issue(C_SET_CHANNEL, {23'd0, 1'b0, 4'd8, 4'd0}, 0, 0, 0, S_NOT_EMPTY);
    issue(C_SET_WINDOW, 32'h1_0001, 0, 1, 32'h0000_0801, S_NOT_EMPTY);
    issue(C_SHARE_EXTENT, 3, 7, 9, 0, S_NOT_OWNED);
    issue(C_SHARE_EXTENT, 1, 7, 3, 0, S_ALREADY);
    issue(C_SHARE_EXTENT, 3, 2, 3, 0, S_OK);
    issue(C_SHARE_EXTENT, 3, 2, 3, 0, S_ALREADY);
    issue(C_SHARE_EXTENT, 3, 6, 3, 0, S_ALREADY);
    issue(C_SHARE_EXTENT, 32'h100 | 0, 9, 3, 0, S_OK);
    sync("extents");

    // releases
    issue(C_RELEASE_EXTENT, 1, 9, 0, 0, S_NOT_MAPPED);
    issue(C_RELEASE_EXTENT, 1, 2, 0, 0, S_HAS_SHARERS);
    issue(C_RELEASE_EXTENT, 3, 2, 0, 0, S_OK);
    issue(C_RELEASE_EXTENT, 0, 9, 0, 0, S_BUSY);
    issue(C_SHARE_EXTENT, 2, 4, 3, 0, S_BUSY);
    issue(C_ADD_EXTENT, 2, 4, 3, 0, S_BUSY);
    issue(C_SET_QOS, 3, 1, 0, 64, S_BUSY);
    issue(C_SET_WINDOW, 3, 0, 0, 0, S_BUSY);
    issue(C_ADD_EXTENT, 3, 4, 10, 0, S_BUSY);
    issue(C_HOST_UP, 3, 0, 0, 0, S_BUSY);
    sync("sharer release started");
    op_num = oldest_ref_op(K_SHARER);
    wait_accepted(op_num);
    finish_op(op_num, S_OK);
    sync("sharer release finished");
    issue(C_RELEASE_EXTENT, 0, 9, 0, 0, S_OK);
    sync("second sharer release started");
    finish_op(oldest_ref_op(K_SHARER), S_OK);
    sync("second sharer release finished");
    issue(C_SET_WINDOW, 32'h1_0003, 32'h10, 32'h20, 32'h0001_0803, S_OK);
    issue(C_SET_WINDOW, 32'h1_0000, 32'h10, 32'h20, 32'h0002_0806, S_OK);
    issue(C_SET_WINDOW, 32'h0_0003, 0, 0, 0, S_OK);
    issue(C_SET_WINDOW, 32'h0_0000, 0, 0, 0, S_OK);
    issue(C_RELEASE_EXTENT, 1, 2, 0, 0, S_OK);
    issue(C_ADD_EXTENT, 4 % NUM_HOSTS, 0, 3, 0, S_BUSY);
    sync("owner release started");
    finish_op(oldest_ref_op(K_OWNER), S_OK);
    sync("owner release finished");
    issue(C_SET_WINDOW, 32'h1_0001, 32'h10, 32'h20, 32'h0000_0801, S_OK);
    issue(C_SET_WINDOW, 32'h0_0001, 0, 0, 0, S_OK);
    issue(C_ADD_EXTENT, 32'h100 | (5 % NUM_HOSTS), 0, 3, 0, S_OK);
    sync("extent added again");
  endtask

  // releases against a full engine queue, a full completion fifo and a slow engine
  task automatic test_engine();
    int nums[$];

    for (int k = 0; k < 6; k++)
      issue(C_ADD_EXTENT, 32'h100 | 32'(k % NUM_HOSTS), 32'(20 + k), 32'(100 + k), 0, S_OK);
    engine_hold_cycles = 3;
    for (int k = 0; k < 4; k++)
      issue(C_RELEASE_EXTENT, 32'(k % NUM_HOSTS), 32'(20 + k), 0, 0,
            (k < NUM_HOSTS) ? S_OK : S_BUSY);
    sync("engine loaded");
    engine_hold_cycles = 0;
    if (NUM_HOSTS >= 5) begin
      issue(C_RELEASE_EXTENT, 4, 24, 0, 0, S_BUSY);
      sync("engine full");
    end

    // finish in reverse order, the second one failing its zero-fill
    foreach (ref_ops[i]) nums.push_front(ref_ops[i].num);
    foreach (nums[i]) begin
      wait_accepted(nums[i]);
      finish_op(nums[i], (i == 1) ? S_ZERO_FAIL : S_OK);
    end
    sync("engine drained");
    expect_read(R_STATUS, 32'd1, "STATUS after the engine drained");

    // an extent left RELEASING cannot come back
    begin
      int dx;
      dx = -1;
      for (int d = 0; d < OWN_ENTRIES; d++) if (ref_ostate[d] == O_RELEASING) dx = d;
      if (dx < 0) begin
        fail("testbench: no extent left RELEASING");
      end else begin
        issue(C_ADD_EXTENT, 1, 40, 32'(dx), 0, S_NOT_FREE);
        issue(C_SHARE_EXTENT, 1, 40, 32'(dx), 0, S_NOT_OWNED);
        issue(C_SET_EXTENT_SIZE, 16, 0, 0, 0, S_NOT_EMPTY);
      end
    end
    sync("releasing extent");

    // a full completion fifo holds the finished operation back
    apb_write(R_INT_ENABLE, 32'(1 << I_COMP));
    ref_int_enable = 1 << I_COMP;
    for (int k = 0; k < QUEUE_DEPTH + 2; k++) begin
      int h;
      int other;
      int num;
      h = k % NUM_HOSTS;
      other = (k + 1) % NUM_HOSTS;
      if (ref_stop[h]) issue(C_HOST_UP, 32'(h), 0, 0, 0, S_OK);
      if (k == QUEUE_DEPTH) begin
        issue(C_ADD_EXTENT, 32'h100 | 32'(h), 60, 300, 0, S_OK);
        issue(C_RELEASE_EXTENT, 32'(h), 60, 0, 0, S_OK);
        drain_responses();
        num = oldest_ref_op(K_OWNER);
      end else begin
        issue(C_HOST_DOWN, 32'(h), 0, 0, 0, S_OK);
        issue(C_HOST_DOWN, 32'(h), 0, 0, 0, S_ALREADY);
        issue(C_HOST_UP, 32'(h), 0, 0, 0, S_BUSY);
        drain_responses();
        num = oldest_ref_op(K_DOWN);
      end
      wait_accepted(num);
      if (k < QUEUE_DEPTH) begin
        finish_op(num, S_OK);
        repeat (30) @(posedge clk);
      end else begin
        model_done_t d;
        bit          got;

        // the reference keeps the operation pending until the design takes it
        d.num = num;
        d.status = S_OK;
        engine_dones.push_back(d);
        repeat (60) @(posedge clk);
        expect_read(R_STATUS, 32'd1 | (32'(QUEUE_DEPTH) << 12) | 32'h0100_0000,
                    "STATUS with a full completion fifo and a held operation");
        @(negedge clk);
        if (!irq) fail("interrupt for a completion record");
        if (!done_valid || (comp_reserved != QUEUE_DEPTH)) fail("finished operation not held back");
        if (k == QUEUE_DEPTH) begin
          issue(C_ADD_EXTENT, 32'(other), 61, 300, 0, S_BUSY);
          issue(C_SHARE_EXTENT, 32'(other), 61, 300, 0, S_BUSY);
          issue(C_SET_WINDOW, 32'(h), 0, 0, 0, S_BUSY);
        end else begin
          issue(C_HOST_UP, 32'(h), 0, 0, 0, S_BUSY);
        end
        drain_responses();
        take_completion(got);
        if (!got) fail("no completion record with a full fifo");
        ref_finish(num, S_OK);
        repeat (30) @(posedge clk);
        if (k == QUEUE_DEPTH) begin
          issue(C_ADD_EXTENT, 32'(other), 61, 300, 0, S_OK);
          drain_responses();
        end else begin
          drain_completions();
        end
      end
    end
    apb_write(R_INT_ENABLE, 32'h00);
    ref_int_enable = 0;
    for (int h = 0; h < NUM_HOSTS; h++) if (ref_stop[h]) issue(C_HOST_UP, 32'(h), 0, 0, 0, S_OK);
    issue(C_HOST_UP, 0, 0, 0, 0, S_ALREADY);
    sync("completion fifo");

    // host-down while a release of the same host is pending, finished in engine order
    issue(C_ADD_EXTENT, 32'h100 | 1, 50, 200, 0, S_OK);
    issue(C_RELEASE_EXTENT, 1, 50, 0, 0, S_OK);
    issue(C_HOST_DOWN, 1, 0, 0, 0, S_OK);
    issue(C_SET_WINDOW, 32'h1_0001, 0, 1, 32'h0000_0801, S_BUSY);
    sync("down during a release");
    nums.delete();
    foreach (ref_ops[i]) nums.push_back(ref_ops[i].num);
    foreach (nums[i]) begin
      wait_accepted(nums[i]);
      finish_op(nums[i], S_OK);
    end
    sync("down after a release");
    issue(C_HOST_UP, 1, 0, 0, 0, S_OK);
    sync("host up");
  endtask

  // random windows against the share formula
  task automatic test_windows(input int rounds);
    int legal_ways[8] = '{1, 2, 3, 4, 6, 8, 12, 16};
    for (int round = 0; round < rounds; round++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        for (int w = 0; w < WINDOWS; w++) begin
          if (ref_wen[h][w]) issue(C_SET_WINDOW, 32'(h) | (32'(w) << 8), 0, 0, 0, S_OK);
        end
      end
      issue(C_SET_EXTENT_SIZE, 32'($urandom_range(16, 30)), 0, 0, 0, S_OK);
      repeat (3) begin
        int h, ways, gran, pos, base, size;
        h = $urandom_range(0, NUM_HOSTS - 1);
        for (int w = 0; w < WINDOWS; w++) begin
          ways = ($urandom_range(0, 1) == 0) ? legal_ways[2+2*$urandom_range(0, 2)] :
              legal_ways[$urandom_range(0, 7)];
          gran = $urandom_range(8, 14);
          pos = $urandom_range(0, ways - 1);
          case ($urandom_range(
              0, 3
          ))
            0: size = $urandom_range(1, 7);
            1: size = $urandom_range(1, 1 << 12);
            2: size = $urandom_range((1 << 24) - 16, (1 << 24) - 1);
            default: size = $urandom_range(1, (1 << 24) - 1);
          endcase
          base = $urandom_range(0, (1 << 24) - size);
          issue(C_SET_WINDOW, 32'(h) | (32'(w) << 8) | (32'($urandom_range(0, 5) != 0) << 16),
                32'(base), 32'(size), 32'(ways) | (32'(gran) << 8) | (32'(pos) << 16), S_OK);
        end
      end
      sync($sformatf("windows round %0d", round));
    end
  endtask

  // log order, lost events and the interrupt bits
  task automatic log_cycle(input logic [SOURCES-1:0] mask);
    @(posedge clk);
    for (int s = 0; s < SOURCES; s++) begin
      log_valid[s] <= mask[s];
      log_evt[s]   <= log_evt_t'($bits(log_evt_t)'({$urandom, $urandom, $urandom}));
    end
  endtask

  task automatic log_quiet();
    @(posedge clk);
    log_valid <= '0;
    repeat (SOURCES + 8) @(posedge clk);
  endtask

  task automatic read_whole_log();
    int n;
    n = lm_log.size();
    for (int s = 0; s < SOURCES; s++) n += int'(lm_held[s]);
    for (int k = 0; k <= n; k++) issue(C_READ_LOG, $urandom, $urandom, 0, 0);
    sync("log read");
  endtask

  task automatic test_log();
    logic [SOURCES-1:0] all;
    all = '1;
    apb_write(R_INT_ENABLE, 32'h06);
    ref_int_enable = 'h06;
    issue(C_READ_LOG, 0, 0, 0, 0, S_LOG_EMPTY);
    sync("empty log");

    // one cycle of every source, then two sources at once
    log_cycle(all);
    log_quiet();
    log_cycle(SOURCES'(5));
    log_cycle('0);
    log_cycle(SOURCES'(1) << (SOURCES - 1));
    log_quiet();
    sync("simultaneous events");
    @(negedge clk);
    if (!irq) fail("interrupt for a non-empty log");
    read_whole_log();

    // back-to-back events overrun the holding registers
    repeat (3) log_cycle(all);
    log_cycle(SOURCES'(3));
    log_quiet();
    sync("overrun");
    if (lm_lost == 0) fail("testbench: overrun lost nothing");
    apb_write(R_INT_STATUS, 32'h04);
    ref_lost_flag = 1'b0;
    sync("lost flag cleared");
    read_whole_log();

    // random storm past a full log
    for (int k = 0; k < 400; k++) begin
      logic [SOURCES-1:0] mask;
      for (int s = 0; s < SOURCES; s++) mask[s] = ($urandom_range(0, 99) < 12);
      log_cycle(mask);
    end
    log_quiet();
    sync("storm");
    if (lm_log.size() != LOG_DEPTH) fail("testbench: storm did not fill the log");
    read_whole_log();

    // a slow trickle after the log drained
    for (int k = 0; k < 200; k++) begin
      log_cycle(SOURCES'(($urandom_range(0, 9) == 0) ? (1 << $urandom_range(0, SOURCES - 1)) : 0));
    end
    log_quiet();
    sync("trickle");
    read_whole_log();
    apb_write(R_INT_ENABLE, 32'h00);
    ref_int_enable = 0;
    apb_write(R_INT_STATUS, 32'h04);
    ref_lost_flag = 1'b0;
    sync("log done");
  endtask

  // random commands, with operations finishing while unrelated commands run
  function automatic int pick_host();
    if ($urandom_range(0, 9) == 0) return $urandom_range(0, 15);
    return $urandom_range(0, (NUM_HOSTS < 4) ? NUM_HOSTS - 1 : 3);
  endfunction

  function automatic int pick_lx(input int h, input bit mapped);
    int r;
    r = $urandom_range(0, 19);
    if (mapped && (r < 10) && (h < NUM_HOSTS)) begin
      int start;
      start = $urandom_range(0, 15);
      for (int x = 0; x < 16; x++) if (ref_fvalid[h][(start+x)%16]) return (start + x) % 16;
    end
    if (r == 18) return FMAP_ENTRIES - 1;
    if (r == 19) return $urandom_range(0, 2047);
    return $urandom_range(0, 15);
  endfunction

  function automatic int pick_dx();
    int r;
    r = $urandom_range(0, 19);
    if (r == 17) return int'(dx_limit()) - 1;
    if (r == 18) return (dx_limit() < 16384) ? int'(dx_limit()) : 16383;
    if (r == 19) return $urandom_range(0, 16383);
    return $urandom_range(0, 7);
  endfunction

  function automatic bit conflicts(input int opcode, input bit [31:0] a0, input bit [31:0] a2,
                                   input model_op_t x);
    int h;
    h = int'(a0[3:0]);
    if (((opcode == C_SET_WINDOW) || (opcode == C_ADD_EXTENT) || (opcode == C_SHARE_EXTENT) ||
         (opcode == C_RELEASE_EXTENT) || (opcode == C_SET_QOS) || (opcode == C_HOST_DOWN) ||
         (opcode == C_HOST_UP)) && (h == x.host)) begin
      return 1'b1;
    end
    if (((opcode == C_ADD_EXTENT) || (opcode == C_SHARE_EXTENT)) && (x.kind != K_DOWN) &&
        (int'(a2[13:0]) == x.dx)) begin
      return 1'b1;
    end
    if ((opcode == C_RELEASE_EXTENT) && (x.kind != K_DOWN)) return 1'b1;
    if (((opcode == C_SET_EXTENT_SIZE) || (opcode == C_SET_CHANNEL)) && (x.kind == K_OWNER)) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic random_command();
    int opcode, r, h;
    bit [31:0] a0, a1, a2, a3;
    bit clash;
    for (int attempt = 0; attempt < 8; attempt++) begin
      r = $urandom_range(0, 99);
      h = pick_host();
      a0 = $urandom;
      a1 = $urandom;
      a2 = $urandom;
      a3 = $urandom;
      a0[3:0] = 4'(h);
      if (r < 22) begin
        opcode   = C_ADD_EXTENT;
        a1[10:0] = 11'(pick_lx(h, 1'b0));
        a2[13:0] = 14'(pick_dx());
      end else if (r < 34) begin
        opcode   = C_SHARE_EXTENT;
        a1[10:0] = 11'(pick_lx(h, 1'b0));
        a2[13:0] = 14'(pick_dx());
      end else if (r < 52) begin
        opcode   = C_RELEASE_EXTENT;
        a1[10:0] = 11'(pick_lx(h, 1'b1));
      end else if (r < 60) begin
        opcode = C_HOST_DOWN;
      end else if (r < 68) begin
        opcode = C_HOST_UP;
      end else if (r < 74) begin
        opcode  = C_SET_QOS;
        a1[7:0] = 8'($urandom_range(0, 255));
        a3[6:0] = 7'($urandom_range(3, 66));
      end else if (r < 78) begin
        opcode = C_SET_WINDOW;
        a2[23:0] = 24'($urandom_range(0, 64));
        a3[4:0] = 5'($urandom_range(1, 16));
        a3[11:8] = 4'($urandom_range(7, 15));
        a3[19:16] = 4'($urandom_range(0, 15));
        a1[23:0] = 24'($urandom_range(0, 1 << 24));
      end else if (r < 81) begin
        opcode  = C_SET_EXTENT_SIZE;
        a0[4:0] = 5'($urandom_range(14, 31));
      end else if (r < 84) begin
        opcode  = C_SET_CHANNEL;
        a0[7:4] = 4'($urandom_range(7, 13));
      end else if (r < 87) begin
        opcode  = C_SET_ZERO_SHARE;
        a0[8:0] = 9'($urandom_range(0, 300));
      end else if (r < 90) begin
        opcode = C_SET_LOAD_LEVELS;
      end else if (r < 95) begin
        opcode = C_READ_LOG;
      end else begin
        opcode = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(13, 255);
      end
      clash = 1'b0;
      foreach (inflight[i]) if (conflicts(opcode, a0, a2, inflight[i])) clash = 1'b1;
      if (!clash) begin
        issue(opcode, a0, a1, a2, a3);
        return;
      end
    end
  endtask

  task automatic random_finish();
    int candidates[$];
    int num, status;
    model_op_t x;
    foreach (engine_ops[i]) begin
      bit decided, earlier;
      decided = 1'b0;
      foreach (engine_dones[j]) if (engine_dones[j].num == engine_ops[i].num) decided = 1'b1;
      foreach (inflight[j]) if (inflight[j].num == engine_ops[i].num) decided = 1'b1;
      earlier = 1'b0;
      if (engine_ops[i].op.kind == MOP_HOST_DOWN) begin
        for (int j = 0; j < i; j++) begin
          if (engine_ops[j].op.host == engine_ops[i].op.host) earlier = 1'b1;
        end
      end
      if (!decided && !earlier) candidates.push_back(engine_ops[i].num);
    end
    if (candidates.size() == 0) return;
    num   = candidates[$urandom_range(0, candidates.size()-1)];
    x.num = -1;
    foreach (ref_ops[i]) if (ref_ops[i].num == num) x = ref_ops[i];
    if (x.num < 0) return;
    foreach (unanswered[i])
      if (conflicts(unanswered[i].opcode, unanswered[i].arg0, unanswered[i].arg2, x)) return;
    status = ((x.kind == K_OWNER) && ($urandom_range(0, 7) == 0)) ? S_ZERO_FAIL : S_OK;
    finish_op(num, status);
  endtask

  task automatic test_random(input int steps);
    bit got;
    for (int step = 0; step < steps; step++) begin
      int r;
      r = $urandom_range(0, 99);
      if ((r < 40) && (unanswered.size() < QUEUE_DEPTH)) begin
        random_command();
      end else if (r < 65) begin
        if (exp_resp.size() > 0) take_response(got);
      end else if (r < 78) begin
        random_finish();
      end else if (r < 92) begin
        if (exp_comp.size() > 0) take_completion(got);
      end else begin
        repeat ($urandom_range(1, 20)) @(posedge clk);
      end
      if ((step % 250) == 249) sync($sformatf("random step %0d", step));
    end
    sync("random end");
  endtask

  initial begin
    int ignored;
    int extra_seed;

    // +seed=N picks another fixed stimulus
    extra_seed = 0;
    ignored = $value$plusargs("seed=%d", extra_seed);
    ignored = $urandom(SEED + 7919 * extra_seed);
    o_done = 1'b0;
    errors = 0;
    next_tag = 1;
    auto_drain = 1'b1;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    log_valid = '0;
    log_evt = '0;
    done_valid = 1'b0;
    done = '0;
    engine_hold_cycles = 0;
    engine_early_retire = EARLY_RETIRE;
    em_cleared = 1'b0;
    total_cycles = 0;
    lost_total = 0;

    do_reset(600);
    test_registers();
    test_queues();

    do_reset(40);
    engine_early_retire = EARLY_RETIRE;
    test_commands();
    engine_early_retire = 1'b1;
    test_engine();
    engine_early_retire = EARLY_RETIRE;

    do_reset(10);
    sync("reset values");
    test_windows(6);

    do_reset(10);
    test_log();

    // random commands with log entries to read
    do_reset(10);
    repeat (80) log_cycle(SOURCES'(($urandom_range(0, 1) != 0) ? $urandom : 0));
    log_quiet();
    sync("random start");
    test_random(RANDOM_STEPS);

    // a second reset clears the state the random run left
    do_reset(10);
    sync("final reset");

    for (int o = 0; o <= C_READ_LOG; o++) begin
      string line;
      line = "";
      for (int st = 0; st < 16; st++) begin
        if (status_seen[o][st] != 0) line = {line, $sformatf(" %0d:%0d", st, status_seen[o][st])};
      end
      $display("%s: opcode %0d status:count%s", NAME, o, line);
    end
    $display("%s: operations finished OK %0d, ZERO_FAIL %0d; events lost %0d", NAME,
             finishes_seen[S_OK], finishes_seen[S_ZERO_FAIL], lost_total);
    $display("%s: done after %0d cycles, %0d errors", NAME, total_cycles, errors);
    o_done = 1'b1;
  end

endmodule
