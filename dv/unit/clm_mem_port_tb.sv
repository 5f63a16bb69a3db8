module clm_mem_port_tb;
  import clm_pkg::*;

  localparam int NUM_HOSTS = 4;
  localparam int DEV_AW = 38;
  localparam logic [PORT_W-1:0] PORT_INDEX = 3'd1;
  localparam int ENTRIES = TRK_ENTRIES;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int DRAIN_CYCLES = 20000;
  localparam int FIXED_LATENCY = 40;
  localparam int EVENT_TIMEOUT = 64;
  localparam logic [HADDR_W-1:0] STRAY_ADDR = '1;

  logic                                     i_clk;
  logic                                     i_rst_n;
  logic                                     i_alloc_valid;
  line_req_t                                i_alloc;
  logic      [TRK_CNT_W-1:0]                o_free;
  logic      [NUM_HOSTS-1:0][TRK_CNT_W-1:0] o_occ;
  logic      [NUM_HOSTS-1:0][          1:0] o_busy;
  logic                                     o_awvalid;
  logic                                     i_awready;
  logic      [ MEM_ID_W-1:0]                o_awid;
  logic      [   DEV_AW-1:0]                o_awaddr;
  logic      [          7:0]                o_awlen;
  logic      [          2:0]                o_awsize;
  logic      [          1:0]                o_awburst;
  logic                                     o_wvalid;
  logic                                     i_wready;
  logic      [   DATA_W-1:0]                o_wdata;
  logic      [   STRB_W-1:0]                o_wstrb;
  logic                                     o_wlast;
  logic                                     i_bvalid;
  logic                                     o_bready;
  logic      [ MEM_ID_W-1:0]                i_bid;
  logic      [          1:0]                i_bresp;
  logic                                     o_arvalid;
  logic                                     i_arready;
  logic      [ MEM_ID_W-1:0]                o_arid;
  logic      [   DEV_AW-1:0]                o_araddr;
  logic      [          7:0]                o_arlen;
  logic      [          2:0]                o_arsize;
  logic      [          1:0]                o_arburst;
  logic                                     i_rvalid;
  logic                                     o_rready;
  logic      [ MEM_ID_W-1:0]                i_rid;
  logic      [   DATA_W-1:0]                i_rdata;
  logic      [          1:0]                i_rresp;
  logic                                     i_rlast;
  logic                                     i_ruser;
  logic      [NUM_HOSTS-1:0]                o_ret_req;
  logic      [NUM_HOSTS-1:0]                o_ret_single;
  logic                                     o_ret_fill_valid;
  logic      [   HOST_W-1:0]                o_ret_fill_host;
  logic                                     i_ret_gnt_valid;
  logic      [   HOST_W-1:0]                i_ret_gnt_host;
  logic      [NUM_HOSTS-1:0]                i_ret_gnt_onehot;
  logic                                     o_ret_valid;
  logic      [   HOST_W-1:0]                o_ret_host;
  ret_line_t                                o_ret;
  logic                                     o_wack_valid;
  wack_t                                    o_wack;
  logic                                     o_pull_valid;
  logic      [   HOST_W-1:0]                o_pull_host;
  logic      [   SLOT_W-1:0]                o_pull_slot;
  logic                                     o_pull_next_valid;
  logic      [   HOST_W-1:0]                o_pull_next_host;
  logic      [   SLOT_W-1:0]                o_pull_next_slot;
  logic                                     i_pull_ready;
  logic                                     i_pull_data_valid;
  wline_t                                   i_pull_data;
  logic                                     o_zero_done;
  logic                                     o_zero_error;
  logic      [          1:0]                o_log_valid;
  log_evt_t  [          1:0]                o_log_evt;

  clm_mem_port #(
      .NUM_HOSTS (NUM_HOSTS),
      .DEV_AW    (DEV_AW),
      .PORT_INDEX(PORT_INDEX)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc_valid    (i_alloc_valid),
      .i_alloc          (i_alloc),
      .o_free           (o_free),
      .o_occ            (o_occ),
      .o_busy           (o_busy),
      .o_awvalid        (o_awvalid),
      .i_awready        (i_awready),
      .o_awid           (o_awid),
      .o_awaddr         (o_awaddr),
      .o_awlen          (o_awlen),
      .o_awsize         (o_awsize),
      .o_awburst        (o_awburst),
      .o_wvalid         (o_wvalid),
      .i_wready         (i_wready),
      .o_wdata          (o_wdata),
      .o_wstrb          (o_wstrb),
      .o_wlast          (o_wlast),
      .i_bvalid         (i_bvalid),
      .o_bready         (o_bready),
      .i_bid            (i_bid),
      .i_bresp          (i_bresp),
      .o_arvalid        (o_arvalid),
      .i_arready        (i_arready),
      .o_arid           (o_arid),
      .o_araddr         (o_araddr),
      .o_arlen          (o_arlen),
      .o_arsize         (o_arsize),
      .o_arburst        (o_arburst),
      .i_rvalid         (i_rvalid),
      .o_rready         (o_rready),
      .i_rid            (i_rid),
      .i_rdata          (i_rdata),
      .i_rresp          (i_rresp),
      .i_rlast          (i_rlast),
      .i_ruser          (i_ruser),
      .o_ret_req        (o_ret_req),
      .o_ret_single     (o_ret_single),
      .o_ret_fill_valid (o_ret_fill_valid),
      .o_ret_fill_host  (o_ret_fill_host),
      .i_ret_gnt_valid  (i_ret_gnt_valid),
      .i_ret_gnt_host   (i_ret_gnt_host),
      .i_ret_gnt_onehot (i_ret_gnt_onehot),
      .o_ret_valid      (o_ret_valid),
      .o_ret_host       (o_ret_host),
      .o_ret            (o_ret),
      .o_wack_valid     (o_wack_valid),
      .o_wack           (o_wack),
      .o_pull_valid     (o_pull_valid),
      .o_pull_host      (o_pull_host),
      .o_pull_slot      (o_pull_slot),
      .o_pull_next_valid(o_pull_next_valid),
      .o_pull_next_host (o_pull_next_host),
      .o_pull_next_slot (o_pull_next_slot),
      .i_pull_ready     (i_pull_ready),
      .i_pull_data_valid(i_pull_data_valid),
      .i_pull_data      (i_pull_data),
      .o_zero_done      (o_zero_done),
      .o_zero_error     (o_zero_error),
      .o_log_valid      (o_log_valid),
      .o_log_evt        (o_log_evt)
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  // one admitted line as the reference sees it
  typedef struct {
    bit                 write;
    bit                 maint;
    int                 host;
    logic [TAG_W-1:0]   tag;
    int                 slot;
    logic [LEVEL_W-1:0] level;
    logic [LINE_AW-1:0] line;
    logic [DATA_W-1:0]  data;
    logic [STRB_W-1:0]  strb;
    logic [DATA_W-1:0]  expect_data;
    bit                 error;
    bit                 answered;
  } op_t;

  // reference: line contents and accesses per line in admission order
  logic [DATA_W-1:0] ref_mem   [logic [LINE_AW-1:0]];
  op_t               line_queue[logic [LINE_AW-1:0]] [$];

  // memory model: its own contents, accesses in flight, responses due
  typedef struct {
    op_t                 op;
    logic [MEM_ID_W-1:0] id;
    longint              due;
    logic [1:0]          resp;
    bit                  poison;
    logic [DATA_W-1:0]   data;
    bit                  stale;
  } mem_access_t;

  logic [DATA_W-1:0] mem_data[logic [LINE_AW-1:0]];
  bit mem_busy[logic [LINE_AW-1:0]];
  mem_access_t mem_reads[$];
  mem_access_t mem_writes[$];
  logic [MEM_ID_W-1:0] aw_queue_id[$];
  logic [LINE_AW-1:0] aw_queue_line[$];
  wline_t w_queue[$];
  bit id_busy[ENTRIES];

  // host side models
  bit rd_slot_busy[NUM_HOSTS][SLOTS];
  bit wr_slot_busy[NUM_HOSTS][SLOTS];
  op_t rd_slot_op[NUM_HOSTS][SLOTS];
  wline_t wbuf[NUM_HOSTS][SLOTS];
  bit pull_pipe_valid[2];
  int pull_pipe_host[2];
  int pull_pipe_slot[2];

  // pull network model, which grants from a register a cycle after the request
  bit pull_grant_r;
  int pull_grant_host_r;
  int pull_grant_slot_r;

  // expected notices, in order
  wack_t expect_wack[$];
  bit expect_zero[$];
  log_evt_t expect_log0[$];
  log_evt_t expect_log1[$];
  longint expect_wack_cycle[$];
  longint expect_zero_cycle[$];
  longint expect_log0_cycle[$];
  longint expect_log1_cycle[$];

  // return check
  bit ret_expected;
  int ret_expect_host;

  // loop bounds kept in variables so the simulator does not unroll the model loops
  int slot_count;

  // knobs
  int line_span;
  int alloc_pct;
  int write_pct;
  int maint_pct;
  int ready_pct;
  int pull_pct;
  int grant_pct;
  int error_pct;
  int min_latency;
  int max_latency;
  int host0_pct;
  int stale_pct;
  bit allocate_on;
  bit check_quiet;
  bit reset_req;
  bit resp_ready;
  logic [TRK_CNT_W-1:0] free_seen;
  logic [NUM_HOSTS-1:0][TRK_CNT_W-1:0] occ_seen;
  logic [NUM_HOSTS-1:0][1:0] busy_seen;

  // statistics
  longint cycle;
  int errors;
  int allocs;
  int reads_done;
  int writes_done;
  int zero_done;
  int w_before_aw;
  int aw_before_w;
  int poisons;
  int rresp_errors;
  int bresp_errors;
  int hazard_allocs;
  int stale_r;
  int stale_b;
  int stale_after_reset;
  int stray_logged;
  int outstanding_reads;
  int outstanding_writes;
  longint r_beats;
  longint w_beats;
  longint measure_cycles;
  bit measuring;
  longint ar_cycle_seen;
  longint r_cycle_seen;
  longint ret_cycle_seen;
  longint aw_cycle_seen;

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  function automatic logic [DATA_W-1:0] merge(logic [DATA_W-1:0] old, logic [DATA_W-1:0] data,
                                              logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] result;
    result = old;
    for (int b = 0; b < STRB_W; b++) if (strb[b]) result[b*8+:8] = data[b*8+:8];
    return result;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] d;
    for (int i = 0; i < DATA_W / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  function automatic logic [LINE_AW-1:0] addr_line(logic [DEV_AW-1:0] addr);
    return LINE_AW'(addr >> LINE_OFF_W);
  endfunction

  function automatic int free_slot(bit write, int host);
    int list[$];
    for (int s = 0; s < slot_count; s++) begin
      if (write ? !wr_slot_busy[host][s] : !rd_slot_busy[host][s]) list.push_back(s);
    end
    if (list.size() == 0) return -1;
    return list[$urandom_range(list.size()-1)];
  endfunction

  // admission: the reference applies each line's accesses in this order
  task automatic admit();
    op_t op;
    int  slot;
    op.write = ($urandom_range(99) < write_pct);
    op.maint = op.write && ($urandom_range(99) < maint_pct);
    if (host0_pct >= 0) begin
      op.host = ($urandom_range(99) < host0_pct) ? 0 : $urandom_range(NUM_HOSTS - 1, 1);
    end else begin
      op.host = $urandom_range(NUM_HOSTS - 1);
    end
    slot = op.maint ? 0 : free_slot(op.write, op.host);
    if (slot < 0) begin
      i_alloc_valid = 1'b0;
      return;
    end
    op.slot = op.maint ? 0 : slot;
    op.tag = TAG_W'($urandom);
    op.level = LEVEL_W'($urandom);
    op.line = (line_span > 0) ? LINE_AW'($urandom_range(line_span - 1)) :
        LINE_AW'({$urandom, $urandom} & ((64'd1 << (DEV_AW - LINE_OFF_W)) - 1));
    op.error = 1'b0;
    op.answered = 1'b0;
    if (!ref_mem.exists(op.line)) ref_mem[op.line] = '0;
    if (op.maint) begin
      op.data = '0;
      op.strb = '1;
    end else if (op.write) begin
      op.data = random_data();
      op.strb = {$urandom, $urandom};
      if ($urandom_range(3) == 0) op.strb = '1;
    end
    if (op.write) begin
      ref_mem[op.line] = merge(ref_mem[op.line], op.data, op.strb);
    end else begin
      op.expect_data = ref_mem[op.line];
    end
    if (line_queue.exists(op.line) && (line_queue[op.line].size() != 0)) hazard_allocs++;
    line_queue[op.line].push_back(op);

    if (op.write && !op.maint) begin
      wr_slot_busy[op.host][slot] = 1'b1;
      wbuf[op.host][slot].data = op.data;
      wbuf[op.host][slot].strb = op.strb;
      outstanding_writes++;
    end else if (op.write) begin
      outstanding_writes++;
    end else begin
      rd_slot_busy[op.host][slot] = 1'b1;
      rd_slot_op[op.host][slot]   = op;
      outstanding_reads++;
    end

    i_alloc_valid = 1'b1;
    i_alloc.maint = op.maint;
    i_alloc.write = op.write;
    i_alloc.host = HOST_W'(op.maint ? 0 : op.host);
    i_alloc.epoch = 1'($urandom);
    i_alloc.tag = op.tag;
    i_alloc.slot = SLOT_W'(op.slot);
    i_alloc.line_addr = op.line;
    i_alloc.level = op.level;
    allocs++;
  endtask

  // an access reaching memory must be the oldest admitted one of its line
  task automatic memory_accept(bit write, logic [LINE_AW-1:0] line, logic [MEM_ID_W-1:0] id,
                               wline_t w, output op_t op);
    if (mem_busy.exists(line) && mem_busy[line]) begin
      fail($sformatf("second access in flight on line %0h", line));
    end
    if (id_busy[id]) fail($sformatf("id %0d reused while in flight", id));
    if (!line_queue.exists(line) || (line_queue[line].size() == 0)) begin
      fail($sformatf("access to line %0h that was never admitted", line));
      op = '{default: 0};
      return;
    end
    op = line_queue[line].pop_front();
    if (op.write != write) begin
      fail($sformatf(
           "line %0h reached memory out of admission order (%s where %s was due)",
           line,
           write ? "write" : "read",
           op.write ? "write" : "read"
           ));
    end
    if (write && ((w.data != op.data) || (w.strb != op.strb))) begin
      fail($sformatf("write data on line %0h does not match the admitted write", line));
    end
    mem_busy[line] = 1'b1;
    id_busy[id] = 1'b1;
  endtask

  // respond with a random due access, if any
  function automatic int due_index(ref mem_access_t list[$]);
    int cand[$];
    foreach (list[i]) if (list[i].due <= cycle) cand.push_back(i);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  // an id with no access of that kind in flight
  function automatic int idle_id(ref mem_access_t list[$]);
    bit busy[ENTRIES];
    int cand[$];
    foreach (busy[i]) busy[i] = 1'b0;
    foreach (list[i]) busy[list[i].id] = 1'b1;
    foreach (busy[i]) if (!busy[i]) cand.push_back(i);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  // a response on an id with no line of its kind, logged unless the port is in reset
  task automatic expect_stray(bit write, logic [MEM_ID_W-1:0] id);
    log_evt_t ev;
    if (!i_rst_n) return;
    ev.kind = EVT_MEM_ERROR;
    ev.host = '0;
    ev.port = PORT_INDEX;
    ev.id   = AXI_ID_W'(id);
    ev.addr = STRAY_ADDR;
    if (write) begin
      expect_log1.push_back(ev);
      expect_log1_cycle.push_back(cycle);
    end else begin
      expect_log0.push_back(ev);
      expect_log0_cycle.push_back(cycle);
    end
    stray_logged++;
  endtask

  task automatic check_notices();
    // return line, one cycle after the grant
    if (o_ret_valid != ret_expected) begin
      fail($sformatf("ret valid %0b, expected %0b", o_ret_valid, ret_expected));
    end
    if (o_ret_valid && ret_expected) begin
      int  s;
      op_t op;
      s = int'(o_ret.slot);
      if (int'(o_ret_host) != ret_expect_host) begin
        fail($sformatf("ret host %0d, granted %0d", o_ret_host, ret_expect_host));
      end else if (!rd_slot_busy[ret_expect_host][s]) begin
        fail($sformatf("ret for host %0d slot %0d with no read there", ret_expect_host, s));
      end else begin
        op = rd_slot_op[ret_expect_host][s];
        if (o_ret.tag != op.tag || o_ret.level != op.level) begin
          fail($sformatf("ret tag or level wrong for host %0d slot %0d", ret_expect_host, s));
        end
        if (o_ret.error != op.error) begin
          fail($sformatf("ret error %0b, expected %0b", o_ret.error, op.error));
        end
        if (!op.error && (o_ret.data != op.expect_data)) begin
          fail($sformatf(
               "ret data wrong for line %0h host %0d slot %0d", op.line, ret_expect_host, s));
        end
        if (!op.answered) begin
          fail($sformatf("ret before the memory answered, host %0d slot %0d", ret_expect_host, s));
        end
        rd_slot_busy[ret_expect_host][s] = 1'b0;
        outstanding_reads--;
        reads_done++;
        ret_cycle_seen = cycle + 1;
      end
    end

    if (o_wack_valid) begin
      if (expect_wack.size() == 0) begin
        fail("write accepted notice before both aw and w were taken");
      end else begin
        wack_t w;
        w = expect_wack.pop_front();
        void'(expect_wack_cycle.pop_front());
        if (o_wack != w) fail("write accepted notice fields wrong");
        if (!wr_slot_busy[o_wack.host][o_wack.slot]) fail("notice for a free write slot");
        wr_slot_busy[o_wack.host][o_wack.slot] = 1'b0;
      end
    end
    if (o_zero_done) begin
      if (expect_zero.size() == 0) begin
        fail("zero done without a zero-fill response");
      end else begin
        bit e;
        e = expect_zero.pop_front();
        void'(expect_zero_cycle.pop_front());
        if (o_zero_error != e) fail($sformatf("zero error %0b, expected %0b", o_zero_error, e));
        zero_done++;
      end
    end
    if (o_log_valid[0]) begin
      if (expect_log0.size() == 0) begin
        fail("read error event without an error response");
      end else begin
        log_evt_t ev;
        ev = expect_log0.pop_front();
        void'(expect_log0_cycle.pop_front());
        if (o_log_evt[0] != ev) fail("read error event fields wrong");
      end
    end
    if (o_log_valid[1]) begin
      if (expect_log1.size() == 0) begin
        fail("write error event without an error response");
      end else begin
        log_evt_t ev;
        ev = expect_log1.pop_front();
        void'(expect_log1_cycle.pop_front());
        if (o_log_evt[1] != ev) fail("write error event fields wrong");
      end
    end

    // notices must not be lost
    if (expect_wack_cycle.size() != 0 && cycle - expect_wack_cycle[0] > EVENT_TIMEOUT)
      fail("write accepted notice missing");
    if (expect_zero_cycle.size() != 0 && cycle - expect_zero_cycle[0] > EVENT_TIMEOUT)
      fail("zero done missing");
    if (expect_log0_cycle.size() != 0 && cycle - expect_log0_cycle[0] > EVENT_TIMEOUT)
      fail("read error event missing");
    if (expect_log1_cycle.size() != 0 && cycle - expect_log1_cycle[0] > EVENT_TIMEOUT)
      fail("write error event missing");
  endtask

  task automatic check_constants();
    if (o_arlen != 8'd0 || o_arsize != 3'd6 || o_arburst != AXI_BURST_INCR)
      fail("ar burst fields wrong");
    if (o_awlen != 8'd0 || o_awsize != 3'd6 || o_awburst != AXI_BURST_INCR || !o_wlast)
      fail("aw or w burst fields wrong");
    if (o_rready !== i_rst_n || o_bready !== i_rst_n) begin
      fail("r or b ready differs from the reset sampled at the last edge");
    end
  endtask

  task automatic step();
    int r_pick;
    int b_pick;
    int stale_id;
    bit stray_r;
    bit stray_b;
    bit ar_fire;
    bit aw_fire;
    bit w_fire;
    bit pull_fire;
    bit pull_cand_valid;
    int pull_cand_host;
    int pull_cand_slot;
    bit pull_grant;
    bit gnt;
    int gnt_host;
    mem_access_t acc;

    @(negedge i_clk);
    free_seen = o_free;
    occ_seen  = o_occ;
    busy_seen = o_busy;
    check_constants();
    check_notices();
    i_rst_n = !reset_req;
    if (check_quiet) begin
      if (o_arvalid || o_awvalid || o_wvalid || o_pull_valid || o_pull_next_valid) begin
        fail("request driven while the port holds no line");
      end
      if ((o_ret_req != '0) || (o_free != TRK_CNT_W'(ENTRIES)) || (o_occ != '0) || (o_busy != '0))
      begin
        fail("port holds a line although every response since the reset was stale");
      end
    end

    // memory responses, held while the port is in reset
    r_pick = due_index(mem_reads);
    b_pick = due_index(mem_writes);
    resp_ready = o_rready;
    i_rvalid = (r_pick >= 0);
    i_rlast = 1'b1;
    i_rid = '0;
    i_rdata = '0;
    i_rresp = RESP_OKAY;
    i_ruser = 1'b0;
    if (r_pick >= 0) begin
      acc = mem_reads[r_pick];
      i_rid = acc.id;
      i_rdata = acc.data;
      i_rresp = acc.resp;
      i_ruser = acc.poison;
    end
    i_bvalid = (b_pick >= 0);
    i_bid = '0;
    i_bresp = RESP_OKAY;
    if (b_pick >= 0) begin
      i_bid   = mem_writes[b_pick].id;
      i_bresp = mem_writes[b_pick].resp;
    end

    // responses on ids that hold no line of their kind, to be dropped
    stray_r = 1'b0;
    stray_b = 1'b0;
    if ((r_pick < 0) && ($urandom_range(99) < stale_pct)) begin
      stale_id = idle_id(mem_reads);
      if (stale_id >= 0) begin
        stray_r = 1'b1;
        i_rvalid = 1'b1;
        i_rid = MEM_ID_W'(stale_id);
        i_rdata = random_data();
        i_rresp = 2'($urandom);
        i_ruser = 1'($urandom);
        stale_r++;
      end
    end
    if ((b_pick < 0) && ($urandom_range(99) < stale_pct)) begin
      stale_id = idle_id(mem_writes);
      if (stale_id >= 0) begin
        stray_b = 1'b1;
        i_bvalid = 1'b1;
        i_bid = MEM_ID_W'(stale_id);
        i_bresp = 2'($urandom);
        stale_b++;
      end
    end

    // channel readiness
    i_arready = ($urandom_range(99) < ready_pct);
    i_awready = ($urandom_range(99) < ready_pct);
    i_wready = ($urandom_range(99) < ready_pct);

    // pull data, two cycles after the grant
    i_pull_data_valid = pull_pipe_valid[1];
    i_pull_data = '0;
    if (pull_pipe_valid[1]) i_pull_data = wbuf[pull_pipe_host[1]][pull_pipe_slot[1]];

    // admission against the registered free count, as the arbiter does
    i_alloc_valid = 1'b0;
    i_alloc = '0;
    if (allocate_on && (o_free != '0) && ($urandom_range(99) < alloc_pct)) admit();

    // return grant for a host that has a line
    gnt = 1'b0;
    gnt_host = 0;
    if ((o_ret_req != '0) && ($urandom_range(99) < grant_pct)) begin
      int cand[$];
      for (int h = 0; h < NUM_HOSTS; h++) if (o_ret_req[h]) cand.push_back(h);
      gnt = 1'b1;
      gnt_host = cand[$urandom_range(cand.size()-1)];
    end
    i_ret_gnt_valid  = gnt;
    i_ret_gnt_host   = HOST_W'(gnt_host);
    i_ret_gnt_onehot = '0;
    if (gnt) i_ret_gnt_onehot[gnt_host] = 1'b1;

    // the grant of last cycle's request, and a grant for the request offered now: the write
    // behind the head while the head takes its grant
    i_pull_ready = pull_grant_r;
    #1;
    pull_cand_valid = pull_grant_r ? o_pull_next_valid : o_pull_valid;
    pull_cand_host  = int'(pull_grant_r ? o_pull_next_host : o_pull_host);
    pull_cand_slot  = int'(pull_grant_r ? o_pull_next_slot : o_pull_slot);
    pull_grant      = i_rst_n && pull_cand_valid && ($urandom_range(99) < pull_pct);

    ar_fire         = o_arvalid && i_arready;
    aw_fire         = o_awvalid && i_awready;
    w_fire          = o_wvalid && i_wready;
    pull_fire       = i_rst_n && i_pull_ready;
    if (pull_fire && (!o_pull_valid || (int'(o_pull_host) != pull_grant_host_r) ||
                      (int'(o_pull_slot) != pull_grant_slot_r))) begin
      fail($sformatf(
           "grant for host %0d slot %0d found another request at the head",
           pull_grant_host_r,
           pull_grant_slot_r
           ));
    end

    @(posedge i_clk);
    cycle++;
    if (measuring) begin
      measure_cycles++;
      if (i_rvalid) r_beats++;
      if (w_fire) w_beats++;
    end

    // r and b handshakes
    if (!resp_ready) begin
      r_pick  = -1;
      b_pick  = -1;
      stray_r = 1'b0;
      stray_b = 1'b0;
    end
    if (stray_r) expect_stray(1'b0, i_rid);
    if (stray_b) expect_stray(1'b1, i_bid);
    if (r_pick >= 0) begin
      op_t op;
      acc = mem_reads[r_pick];
      mem_reads.delete(r_pick);
      op = acc.op;
      mem_busy[op.line] = 1'b0;
      id_busy[acc.id] = 1'b0;
      r_cycle_seen = cycle;
      if (acc.stale) begin
        stale_after_reset++;
        expect_stray(1'b0, acc.id);
      end else if (!op.maint) begin
        rd_slot_op[op.host][op.slot].error = acc.poison || (acc.resp != RESP_OKAY);
        rd_slot_op[op.host][op.slot].answered = 1'b1;
      end
      if (!acc.stale && (acc.poison || (acc.resp != RESP_OKAY))) begin
        log_evt_t ev;
        ev.kind = acc.poison ? EVT_POISON : EVT_MEM_ERROR;
        ev.host = HOST_W'(op.host);
        ev.port = PORT_INDEX;
        ev.id   = AXI_ID_W'(op.tag);
        ev.addr = HADDR_W'({op.line, LINE_OFF_W'(0)});
        expect_log0.push_back(ev);
        expect_log0_cycle.push_back(cycle);
      end
    end
    if (b_pick >= 0) begin
      op_t op;
      acc = mem_writes[b_pick];
      mem_writes.delete(b_pick);
      op = acc.op;
      mem_busy[op.line] = 1'b0;
      id_busy[acc.id] = 1'b0;
      if (acc.stale) begin
        stale_after_reset++;
        expect_stray(1'b1, acc.id);
      end else begin
        outstanding_writes--;
        writes_done++;
      end
      if (!acc.stale && op.maint) begin
        expect_zero.push_back(acc.resp != RESP_OKAY);
        expect_zero_cycle.push_back(cycle);
      end
      if (!acc.stale && (acc.resp != RESP_OKAY)) begin
        log_evt_t ev;
        ev.kind = EVT_MEM_ERROR;
        ev.host = HOST_W'(op.maint ? 0 : op.host);
        ev.port = PORT_INDEX;
        ev.id   = AXI_ID_W'(op.tag);
        ev.addr = HADDR_W'({op.line, LINE_OFF_W'(0)});
        expect_log1.push_back(ev);
        expect_log1_cycle.push_back(cycle);
      end
    end

    // ar
    if (ar_fire) begin
      op_t op;
      wline_t none;
      none = '0;
      ar_cycle_seen = cycle;
      memory_accept(1'b0, addr_line(o_araddr), o_arid, none, op);
      if (!mem_data.exists(addr_line(o_araddr))) mem_data[addr_line(o_araddr)] = '0;
      acc.op = op;
      acc.id = o_arid;
      acc.stale = 1'b0;
      acc.due = cycle + longint'($urandom_range(max_latency - min_latency)) + min_latency - 1;
      acc.poison = ($urandom_range(999) < error_pct);
      acc.resp = (!acc.poison && ($urandom_range(999) < error_pct)) ? RESP_SLVERR : RESP_OKAY;
      acc.data = mem_data[addr_line(o_araddr)];
      if (acc.poison) poisons++;
      if (acc.resp != RESP_OKAY) rresp_errors++;
      mem_reads.push_back(acc);
    end

    // aw and w pair up in order
    if (w_fire && !aw_fire && aw_queue_id.size() == 0) w_before_aw++;
    if (aw_fire) begin
      aw_queue_id.push_back(o_awid);
      aw_queue_line.push_back(addr_line(o_awaddr));
      aw_cycle_seen = cycle;
      if (w_queue.size() == 0 && !w_fire) aw_before_w++;
    end
    if (w_fire) begin
      wline_t w;
      w.data = o_wdata;
      w.strb = o_wstrb;
      w_queue.push_back(w);
    end
    while (aw_queue_id.size() != 0 && w_queue.size() != 0) begin
      op_t op;
      logic [LINE_AW-1:0] line;
      wline_t w;
      line = aw_queue_line.pop_front();
      w = w_queue.pop_front();
      acc.id = aw_queue_id.pop_front();
      memory_accept(1'b1, line, acc.id, w, op);
      if (!mem_data.exists(line)) mem_data[line] = '0;
      mem_data[line] = merge(mem_data[line], w.data, w.strb);
      acc.op = op;
      acc.stale = 1'b0;
      acc.due = cycle + longint'($urandom_range(max_latency - min_latency)) + min_latency - 1;
      acc.poison = 1'b0;
      acc.resp = ($urandom_range(999) < error_pct) ? RESP_SLVERR : RESP_OKAY;
      if (acc.resp != RESP_OKAY) bresp_errors++;
      mem_writes.push_back(acc);
      if (!op.maint && op.write) begin
        wack_t n;
        n.host  = HOST_W'(op.host);
        n.tag   = op.tag;
        n.slot  = SLOT_W'(op.slot);
        n.level = op.level;
        expect_wack.push_back(n);
        expect_wack_cycle.push_back(cycle);
      end
    end

    // pull pipeline
    pull_pipe_valid[1] = pull_pipe_valid[0];
    pull_pipe_host[1]  = pull_pipe_host[0];
    pull_pipe_slot[1]  = pull_pipe_slot[0];
    pull_pipe_valid[0] = pull_fire;
    pull_pipe_host[0]  = pull_grant_host_r;
    pull_pipe_slot[0]  = pull_grant_slot_r;
    if (pull_fire && !wr_slot_busy[pull_grant_host_r][pull_grant_slot_r]) begin
      fail($sformatf(
           "pull of host %0d slot %0d that holds no write", pull_grant_host_r, pull_grant_slot_r));
    end
    pull_grant_r = pull_grant;
    pull_grant_host_r = pull_cand_host;
    pull_grant_slot_r = pull_cand_slot;

    ret_expected = gnt;
    ret_expect_host = gnt_host;
  endtask

  task automatic set_phase(int span, int a_pct, int w_pct, int m_pct, int r_pct, int p_pct,
                           int g_pct, int e_pct, int lat_min, int lat_max);
    line_span = span;
    alloc_pct = a_pct;
    write_pct = w_pct;
    maint_pct = m_pct;
    ready_pct = r_pct;
    pull_pct = p_pct;
    grant_pct = g_pct;
    error_pct = e_pct;
    min_latency = lat_min;
    max_latency = lat_max;
    host0_pct = -1;
    stale_pct = 0;
    allocate_on = 1'b1;
  endtask

  task automatic drain();
    int c;
    allocate_on = 1'b0;
    ready_pct = 100;
    pull_pct = 100;
    grant_pct = 100;
    c = 0;
    while ((outstanding_reads != 0 || outstanding_writes != 0 || expect_wack.size() != 0 ||
            expect_zero.size() != 0 || expect_log0.size() != 0 || expect_log1.size() != 0 ||
            free_seen != TRK_CNT_W'(ENTRIES)) && c < DRAIN_CYCLES) begin
      step();
      c++;
    end
    repeat (4) step();
    if (outstanding_reads != 0 || outstanding_writes != 0) begin
      fail($sformatf("drain left %0d reads and %0d writes", outstanding_reads, outstanding_writes));
    end
    if (expect_wack.size() != 0 || expect_zero.size() != 0 || expect_log0.size() != 0 ||
        expect_log1.size() != 0) begin
      fail("notices left after drain");
    end
    if (free_seen != TRK_CNT_W'(ENTRIES) || occ_seen != '0 || busy_seen != '0) begin
      fail($sformatf("counts after drain: free %0d", free_seen));
    end
  endtask

  // reset of the port alone while the memory keeps answering
  task automatic block_reset();
    int c;
    allocate_on = 1'b0;
    reset_req   = 1'b1;
    step();

    // the port now holds nothing, so whatever the memory still owes is stale
    foreach (mem_reads[i]) mem_reads[i].stale = 1'b1;
    foreach (mem_writes[i]) mem_writes[i].stale = 1'b1;
    aw_queue_id.delete();
    aw_queue_line.delete();
    w_queue.delete();
    line_queue.delete();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int s = 0; s < slot_count; s++) begin
        rd_slot_busy[h][s] = 1'b0;
        wr_slot_busy[h][s] = 1'b0;
      end
    end
    expect_wack.delete();
    expect_wack_cycle.delete();
    expect_zero.delete();
    expect_zero_cycle.delete();
    expect_log0.delete();
    expect_log0_cycle.delete();
    expect_log1.delete();
    expect_log1_cycle.delete();
    outstanding_reads  = 0;
    outstanding_writes = 0;
    for (int i = 0; i < 2; i++) pull_pipe_valid[i] = 1'b0;
    pull_grant_r = 1'b0;
    ret_expected = 1'b0;
    $display("block reset at cycle %0d with %0d reads and %0d writes at memory", cycle,
             mem_reads.size(), mem_writes.size());
    if (mem_reads.size() == 0 || mem_writes.size() == 0) fail("block reset found no traffic");

    check_quiet = 1'b1;
    repeat (3) step();
    reset_req = 1'b0;
    c = 0;
    while ((mem_reads.size() != 0 || mem_writes.size() != 0) && c < DRAIN_CYCLES) begin
      step();
      c++;
    end
    if (mem_reads.size() != 0 || mem_writes.size() != 0) fail("stale responses never came");
    repeat (4) step();
    check_quiet = 1'b0;

    // writes that reached memory before the reset are kept, later ones are lost
    ref_mem = mem_data;
  endtask

  // one read and one write on an idle port
  task automatic idle_latency();
    longint start;
    set_phase(0, 0, 0, 0, 100, 100, 100, 0, FIXED_LATENCY, FIXED_LATENCY);
    repeat (4) step();

    start = cycle + 1;
    ar_cycle_seen = -1;
    r_cycle_seen = -1;
    ret_cycle_seen = -1;
    allocate_on = 1'b1;
    alloc_pct = 100;
    write_pct = 0;
    step();
    allocate_on = 1'b0;
    repeat (FIXED_LATENCY + 10) step();
    $display("idle read: alloc cycle %0d, ar taken %0d, r taken %0d, ret valid %0d", start,
             ar_cycle_seen, r_cycle_seen, ret_cycle_seen);
    if (ar_cycle_seen - start != 1) fail("idle read: ar not valid in the cycle after admission");
    if (ret_cycle_seen - r_cycle_seen != 3) fail("idle read: line not returned 3 cycles after r");

    aw_cycle_seen = -1;
    start = cycle + 1;
    allocate_on = 1'b1;
    write_pct = 100;
    maint_pct = 0;
    step();
    allocate_on = 1'b0;
    repeat (FIXED_LATENCY + 10) step();
    $display("idle write: alloc cycle %0d, aw taken %0d", start, aw_cycle_seen);
    if (aw_cycle_seen - start != 4) fail("idle write: aw not valid four cycles after admission");
  endtask

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "clm_mem_port_tb: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    int  seed;
    real ratio;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    slot_count = SLOTS;

    cycle = 0;
    errors = 0;
    allocs = 0;
    reads_done = 0;
    writes_done = 0;
    zero_done = 0;
    w_before_aw = 0;
    aw_before_w = 0;
    poisons = 0;
    rresp_errors = 0;
    bresp_errors = 0;
    hazard_allocs = 0;
    stale_r = 0;
    stale_b = 0;
    stale_after_reset = 0;
    stray_logged = 0;
    check_quiet = 1'b0;
    reset_req = 1'b0;
    outstanding_reads = 0;
    outstanding_writes = 0;
    r_beats = 0;
    w_beats = 0;
    measure_cycles = 0;
    measuring = 1'b0;
    ret_expected = 1'b0;
    ret_expect_host = 0;
    for (int i = 0; i < 2; i++) pull_pipe_valid[i] = 1'b0;
    pull_grant_r = 1'b0;
    for (int i = 0; i < ENTRIES; i++) id_busy[i] = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int s = 0; s < slot_count; s++) begin
        rd_slot_busy[h][s] = 1'b0;
        wr_slot_busy[h][s] = 1'b0;
      end
    end

    i_rst_n = 1'b0;
    i_alloc_valid = 1'b0;
    i_alloc = '0;
    i_awready = 1'b0;
    i_wready = 1'b0;
    i_arready = 1'b0;
    i_bvalid = 1'b0;
    i_bid = '0;
    i_bresp = '0;
    i_rvalid = 1'b0;
    i_rid = '0;
    i_rdata = '0;
    i_rresp = '0;
    i_rlast = 1'b0;
    i_ruser = 1'b0;
    i_ret_gnt_valid = 1'b0;
    i_ret_gnt_host = '0;
    i_ret_gnt_onehot = '0;
    i_pull_ready = 1'b0;
    i_pull_data_valid = 1'b0;
    i_pull_data = '0;
    repeat (4) @(posedge i_clk);
    @(negedge i_clk);
    i_rst_n = 1'b1;

    idle_latency();

    // hazards on few lines, backpressure everywhere, responses out of order, errors
    set_phase(8, 80, 50, 20, 60, 60, 70, 20, 1, 60);
    stale_pct = 10;
    repeat (20000) step();
    $display("hazard phase: %0d allocations, %0d behind a hazard", allocs, hazard_allocs);

    // wide addresses, light backpressure
    set_phase(0, 90, 40, 10, 90, 90, 90, 5, 5, 80);
    stale_pct = 10;
    repeat (10000) step();

    // one host seldom has a line waiting while the others queue several
    set_phase(0, 90, 20, 0, 90, 90, 50, 0, 1, 30);
    host0_pct = 3;
    repeat (20000) step();

    // reset in mid traffic, then carry on
    set_phase(32, 90, 50, 10, 80, 80, 60, 5, 20, 60);
    repeat (2000) step();
    block_reset();
    $display("after the reset: %0d stale responses dropped", stale_after_reset);
    set_phase(32, 90, 50, 10, 80, 80, 60, 5, 1, 60);
    repeat (5000) step();

    // throughput: random reads, fixed latency, no backpressure, the host side always takes a line
    set_phase(0, 100, 0, 0, 100, 100, 100, 0, FIXED_LATENCY, FIXED_LATENCY);
    repeat (500) step();
    measuring = 1'b1;
    repeat (10000) step();
    measuring = 1'b0;
    ratio = real'(r_beats) / real'(measure_cycles);
    $display("read throughput: r data on %0d of %0d cycles (%0.1f%%)", r_beats, measure_cycles,
             100.0 * ratio);
    if (ratio < 0.90) fail("read throughput below 90%");

    // throughput: random writes with some zero-fill, no backpressure, every pull granted
    set_phase(0, 100, 100, 10, 100, 100, 100, 0, FIXED_LATENCY, FIXED_LATENCY);
    repeat (500) step();
    measure_cycles = 0;
    measuring = 1'b1;
    repeat (10000) step();
    measuring = 1'b0;
    ratio = real'(w_beats) / real'(measure_cycles);
    $display("write throughput: w data on %0d of %0d cycles (%0.1f%%)", w_beats, measure_cycles,
             100.0 * ratio);
    if (ratio < 0.90) fail("write throughput below 90%");

    // writes only, with W and AW taken in either order
    set_phase(64, 100, 100, 10, 50, 80, 90, 10, 1, 40);
    repeat (10000) step();

    drain();

    $display("allocations %0d, reads %0d, writes %0d, zero-fill %0d", allocs, reads_done,
             writes_done, zero_done);
    $display("w before aw %0d, aw before w %0d, poison %0d, rresp errors %0d, bresp errors %0d",
             w_before_aw, aw_before_w, poisons, rresp_errors, bresp_errors);
    $display("stray r %0d, stray b %0d, stale after the reset %0d, logged %0d", stale_r, stale_b,
             stale_after_reset, stray_logged);
    if (hazard_allocs == 0 || w_before_aw == 0 || aw_before_w == 0 || poisons == 0 ||
        rresp_errors == 0 || bresp_errors == 0 || zero_done == 0 || stale_r == 0 ||
        stale_b == 0 || stale_after_reset == 0 || stray_logged == 0) begin
      fail("a scenario was not reached");
    end

    if (errors != 0) $fatal(1, "clm_mem_port_tb: %0d errors", errors);
    $display("PASS clm_mem_port_tb");
    $finish;
  end

endmodule
