module clm_host_port_tb;
  import clm_pkg::*;

  localparam int NUM_PORTS = 4;
  localparam int DEV_AW = 38;
  localparam int FMAP_ENTRIES = 512;
  localparam logic [HOST_W-1:0] HOST = 4'd3;
  localparam int EXT_LOG = 16;
  localparam int EXT_LINE_BITS = EXT_LOG - LINE_OFF_W;
  localparam int WIN_UNIT = 1;
  localparam int MAPPED_LX = 16;
  localparam int USED_LX = 20;
  localparam int CHAN_GRAN_LINES_LOG = 2;
  localparam int PORTS_LOG = 2;
  localparam int INIT_CYCLES = 40;
  localparam int RANDOM_CYCLES = 30000;
  localparam int FIRST_STOP = 10000;
  localparam int STOP_SPACING = 10000;
  localparam int DRAIN_LIMIT = 20000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int DEFAULT_SEED = 1;
  localparam int FRONT_SLOTS = 5;
  localparam int ADM_CHECKS_MIN = 1000;

  // dut
  logic                                      i_clk;
  logic                                      i_rst_n;
  logic                                      i_awvalid;
  logic                                      o_awready;
  logic        [ AXI_ID_W-1:0]               i_awid;
  logic        [  HADDR_W-1:0]               i_awaddr;
  logic        [          7:0]               i_awlen;
  logic        [          2:0]               i_awsize;
  logic        [          1:0]               i_awburst;
  logic                                      i_wvalid;
  logic                                      o_wready;
  logic        [   DATA_W-1:0]               i_wdata;
  logic        [   STRB_W-1:0]               i_wstrb;
  logic                                      i_wlast;
  logic                                      o_bvalid;
  logic                                      i_bready;
  logic        [ AXI_ID_W-1:0]               o_bid;
  logic        [          1:0]               o_bresp;
  logic        [  LEVEL_W-1:0]               o_buser;
  logic                                      i_arvalid;
  logic                                      o_arready;
  logic        [ AXI_ID_W-1:0]               i_arid;
  logic        [  HADDR_W-1:0]               i_araddr;
  logic        [          7:0]               i_arlen;
  logic        [          2:0]               i_arsize;
  logic        [          1:0]               i_arburst;
  logic                                      o_rvalid;
  logic                                      i_rready;
  logic        [ AXI_ID_W-1:0]               o_rid;
  logic        [   DATA_W-1:0]               o_rdata;
  logic        [          1:0]               o_rresp;
  logic                                      o_rlast;
  logic        [  LEVEL_W-1:0]               o_ruser;
  logic                                      i_init_done;
  win_cfg_t    [  WINDOWS-1:0]               i_win;
  chan_cfg_t                                 i_chan;
  logic                                      i_stop;
  logic                                      i_restart;
  logic                                      o_charge_valid;
  logic        [  LINES_W-1:0]               o_charge_lines;
  logic                                      i_bucket_neg;
  logic                                      o_lk_valid;
  logic        [     LX_W-1:0]               o_lk_lx;
  logic                                      i_lk_ready;
  fmap_entry_t                               i_lk_entry;
  logic                                      i_lk_epoch;
  logic        [          1:0]               o_pend_busy;
  logic        [NUM_PORTS-1:0]               o_head_valid;
  piece_t      [NUM_PORTS-1:0]               o_head;
  logic        [NUM_PORTS-1:0]               i_adm_valid;
  logic        [NUM_PORTS-1:0]               i_adm_last;
  logic        [NUM_PORTS-1:0][QLINES_W-1:0] o_queued_lines;
  logic                                      i_ret_valid;
  ret_line_t                                 i_ret;
  logic        [NUM_PORTS-1:0]               i_wack_valid;
  wack_t       [NUM_PORTS-1:0]               i_wack;
  logic                                      i_pull_valid;
  logic        [   SLOT_W-1:0]               i_pull_slot;
  wline_t                                    o_pull_data;
  logic                                      o_log_valid;
  log_evt_t                                  o_log_evt;

  clm_host_port #(
      .NUM_PORTS   (NUM_PORTS),
      .DEV_AW      (DEV_AW),
      .FMAP_ENTRIES(FMAP_ENTRIES),
      .HOST_INDEX  (HOST)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_awvalid     (i_awvalid),
      .o_awready     (o_awready),
      .i_awid        (i_awid),
      .i_awaddr      (i_awaddr),
      .i_awlen       (i_awlen),
      .i_awsize      (i_awsize),
      .i_awburst     (i_awburst),
      .i_awlock      (1'b0),
      .i_wvalid      (i_wvalid),
      .o_wready      (o_wready),
      .i_wdata       (i_wdata),
      .i_wstrb       (i_wstrb),
      .i_wlast       (i_wlast),
      .o_bvalid      (o_bvalid),
      .i_bready      (i_bready),
      .o_bid         (o_bid),
      .o_bresp       (o_bresp),
      .o_buser       (o_buser),
      .i_arvalid     (i_arvalid),
      .o_arready     (o_arready),
      .i_arid        (i_arid),
      .i_araddr      (i_araddr),
      .i_arlen       (i_arlen),
      .i_arsize      (i_arsize),
      .i_arburst     (i_arburst),
      .i_arlock      (1'b1),
      .o_rvalid      (o_rvalid),
      .i_rready      (i_rready),
      .o_rid         (o_rid),
      .o_rdata       (o_rdata),
      .o_rresp       (o_rresp),
      .o_rlast       (o_rlast),
      .o_ruser       (o_ruser),
      .i_init_done   (i_init_done),
      .i_win         (i_win),
      .i_ext_log     (EXT_LOG_W'(EXT_LOG)),
      .i_chan        (i_chan),
      .i_stop        (i_stop),
      .i_restart     (i_restart),
      .o_charge_valid(o_charge_valid),
      .o_charge_lines(o_charge_lines),
      .i_bucket_neg  (i_bucket_neg),
      .o_lk_valid    (o_lk_valid),
      .o_lk_lx       (o_lk_lx),
      .i_lk_ready    (i_lk_ready),
      .i_lk_entry    (i_lk_entry),
      .i_lk_epoch    (i_lk_epoch),
      .o_pend_busy   (o_pend_busy),
      .o_head_valid  (o_head_valid),
      .o_head        (o_head),
      .i_adm_valid   (i_adm_valid),
      .i_adm_last    (i_adm_last),
      .o_queued_lines(o_queued_lines),
      .i_ret_valid   (i_ret_valid),
      .i_ret         (i_ret),
      .i_wack_valid  (i_wack_valid),
      .i_wack        (i_wack),
      .i_pull_valid  (i_pull_valid),
      .i_pull_slot   (i_pull_slot),
      .o_pull_data   (o_pull_data),
      .o_log_valid   (o_log_valid),
      .o_log_evt     (o_log_evt)
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  // loop bounds held in variables, so that the wide per-lane loops stay loops when compiled
  int word_count = DATA_W / 32;
  int lane_count = STRB_W;

  // one host request as the master sees it
  class request;
    bit                       write;
    logic      [AXI_ID_W-1:0] id;
    logic      [ HADDR_W-1:0] addr;
    logic      [         7:0] len;
    logic      [         2:0] size;
    logic      [         1:0] burst;
    longint                   first_line;
    int                       lines;
    dec_err_e                 dec_err;
    bit                       fail;
    logic      [         1:0] fail_resp;
    evt_type_e                kind;
    int                       lx;
    logic      [ LEVEL_W-1:0] level;
    logic      [  DATA_W-1:0] line_data  [MAX_LINES];
    bit                       line_error [MAX_LINES];
    int                       beat;
    int                       notices;
  endclass

  // fixed forward map, channel model and memory pattern
  fmap_entry_t fmap      [FMAP_ENTRIES];
  logic        map_epoch;

  function automatic longint dev_line_of(longint host_line);
    longint offset;
    longint lx;
    offset = host_line - (longint'(WIN_UNIT) << (UNIT_SHIFT - LINE_OFF_W));
    lx = offset >> EXT_LINE_BITS;
    return (longint'(fmap[lx].dx) << EXT_LINE_BITS) | (offset & ((1 << EXT_LINE_BITS) - 1));
  endfunction

  function automatic int port_of(longint dev_line);
    int select;
    int fold;
    select = int'((dev_line >> CHAN_GRAN_LINES_LOG) & ((1 << PORTS_LOG) - 1));
    fold   = int'((dev_line >> (CHAN_GRAN_LINES_LOG + PORTS_LOG)) & ((1 << PORTS_LOG) - 1));
    return select ^ fold;
  endfunction

  function automatic longint local_of(longint dev_line);
    return ((dev_line >> (CHAN_GRAN_LINES_LOG + PORTS_LOG)) << CHAN_GRAN_LINES_LOG) |
        (dev_line & ((1 << CHAN_GRAN_LINES_LOG) - 1));
  endfunction

  function automatic longint mem_key(int port, longint local_line);
    return (longint'(port) << 40) | local_line;
  endfunction

  function automatic longint key_of_host(longint host_line);
    longint dev;
    dev = dev_line_of(host_line);
    return mem_key(port_of(dev), local_of(dev));
  endfunction

  function automatic logic [DATA_W-1:0] pattern(longint key);
    logic [DATA_W-1:0] data;
    for (int w = 0; w < word_count; w++) begin
      data[w*32+:32] = 32'(key * 32'h9E3779B1) ^ 32'(w * 32'h85EBCA77) ^ 32'(key >> 20);
    end
    return data;
  endfunction

  function automatic logic [LEVEL_W-1:0] level_of(longint key, bit write);
    return LEVEL_W'((key ^ (key >> 40)) * 7 + (write ? 3 : 0));
  endfunction

  function automatic bit poisoned(longint key);
    return ((key * 13 + (key >> 40)) % 31) == 5;
  endfunction

  // memory behind the ports and the host's view of it
  logic   [DATA_W-1:0] memory         [longint];
  logic   [DATA_W-1:0] reference      [longint];
  wline_t              write_expect   [longint];
  longint              host_of_key    [longint];
  request              request_of_line[longint];
  bit                  line_busy      [longint];

  function automatic logic [DATA_W-1:0] memory_read(longint key);
    return memory.exists(key) ? memory[key] : pattern(key);
  endfunction

  function automatic logic [DATA_W-1:0] reference_read(longint host_line);
    return reference.exists(host_line) ? reference[host_line] : memory_read(key_of_host(host_line));
  endfunction

  // beat addresses as the protocol defines them
  function automatic longint beat_address(request r, int n);
    longint size_bytes;
    longint aligned;
    longint container;
    longint base;
    size_bytes = longint'(1) << r.size;
    aligned = longint'(r.addr) & ~(size_bytes - 1);
    if (r.burst == AXI_BURST_WRAP) begin
      container = size_bytes * (longint'(r.len) + 1);
      base = longint'(r.addr) & ~(container - 1);
      return base + ((longint'(r.addr) - base + n * size_bytes) % container);
    end
    if (n == 0) return longint'(r.addr);
    return aligned + n * size_bytes;
  endfunction

  // expected outcome of a new request
  function automatic void classify(request r);
    longint size_bytes;
    longint bytes;
    longint base;
    longint last_byte;
    longint offset;
    bit     burst_bad;

    size_bytes = longint'(1) << r.size;
    bytes = size_bytes * (longint'(r.len) + 1);
    if (r.burst == AXI_BURST_WRAP) base = longint'(r.addr) & ~(bytes - 1);
    else base = longint'(r.addr) & ~(size_bytes - 1);
    last_byte = base + bytes - 1;
    r.first_line = base >> LINE_OFF_W;
    r.lines = int'((last_byte >> LINE_OFF_W) - r.first_line + 1);

    burst_bad = (r.size > 3'd6) || (bytes > 256) || (r.burst == AXI_BURST_FIXED) ||
        (r.burst == 2'b11);
    if (r.burst == AXI_BURST_WRAP) begin
      burst_bad = burst_bad || !(r.len inside {8'd1, 8'd3, 8'd7, 8'd15}) ||
          ((longint'(r.addr) & (size_bytes - 1)) != 0);
    end
    if (r.burst == AXI_BURST_INCR) begin
      burst_bad = burst_bad || ((base >> 12) != (last_byte >> 12));
    end

    offset = longint'(r.addr) - (longint'(WIN_UNIT) << UNIT_SHIFT);
    r.lx   = int'(offset >> EXT_LOG);
    if (burst_bad) begin
      r.dec_err = DERR_BURST;
      r.lines   = 1;
    end else if ((longint'(r.addr) >> UNIT_SHIFT) != WIN_UNIT) begin
      r.dec_err = DERR_DECODE;
    end else if (r.lx >= FMAP_ENTRIES) begin
      r.dec_err = DERR_RANGE;
    end else begin
      r.dec_err = DERR_NONE;
    end

    r.fail = (r.dec_err != DERR_NONE) || !fmap[r.lx].valid || (r.write && !fmap[r.lx].rw);
    r.fail_resp = (r.dec_err == DERR_DECODE) ? RESP_DECERR : RESP_SLVERR;
    r.kind = ((r.dec_err == DERR_DECODE) || (r.dec_err == DERR_BURST)) ? EVT_DECODE : EVT_ISOLATION;
    r.level = '0;
  endfunction

  // a random request; null when its lines are busy
  function automatic request make_request(bit write);
    request r;
    int     choice;
    longint extent;
    int     max_len;
    r = new();
    r.write = write;
    r.id = ($urandom % 5 == 0) ? AXI_ID_W'($urandom) : AXI_ID_W'($urandom % 6);
    choice = $urandom % 100;
    // a beat wider than the bus is a burst error
    if (choice < 70) r.size = 3'd6;
    else if (choice < 73) r.size = 3'd7;
    else r.size = 3'($urandom % 7);
    r.burst = ($urandom % 5 == 0) ? AXI_BURST_WRAP : AXI_BURST_INCR;
    if (r.burst == AXI_BURST_WRAP) begin
      case ($urandom % 4)
        0: r.len = 8'd1;
        1: r.len = 8'd3;
        2: r.len = 8'd7;
        default: r.len = 8'd15;
      endcase
      while (((r.len + 1) << r.size) > 256) r.len = r.len >> 1;
    end else begin
      max_len = (256 >> r.size) - 1;
      if (max_len > 255) max_len = 255;
      r.len = ($urandom % 3 == 0) ? 8'($urandom % (max_len + 1)) : 8'($urandom % 2);
    end

    extent = $urandom % USED_LX;
    choice = $urandom % 100;
    r.addr = HADDR_W'((longint'(WIN_UNIT) << UNIT_SHIFT) + (extent << EXT_LOG) +
                      (($urandom % 1024) << LINE_OFF_W) + ($urandom % 64));
    if (choice < 3) begin
      r.addr = HADDR_W'((longint'(WIN_UNIT + 1) << UNIT_SHIFT) + ($urandom % 4096));
    end else if (choice < 6) begin
      r.addr = HADDR_W'((longint'(WIN_UNIT) << UNIT_SHIFT) +
                        (longint'(FMAP_ENTRIES + ($urandom % 64)) << EXT_LOG) + ($urandom % 4096));
    end else if (choice < 9) begin
      r.burst = AXI_BURST_FIXED;
      r.len   = 8'($urandom);
    end else if (choice < 10) begin
      r.burst = AXI_BURST_INCR;
      r.size  = 3'd6;
      r.len   = 8'd4 + 8'($urandom % 4);
    end

    // start addresses aligned as the protocol wants, mostly
    if (($urandom % 8) != 0) r.addr = r.addr & ~HADDR_W'((1 << r.size) - 1);
    classify(r);
    // lines are reserved from here, as a waiting request is not ordered against a later one
    if (r.dec_err != DERR_BURST) begin
      for (int i = 0; i < r.lines; i++) begin
        if (line_busy.exists(r.first_line + i)) return null;
      end
      for (int i = 0; i < r.lines; i++) line_busy[r.first_line+i] = 1;
    end
    return r;
  endfunction

  // master state
  request read_pending  [int][$];
  request write_pending [int][$];
  request lookup_queue  [$];
  request log_queue     [$];
  request outstanding   [$];
  request ar_request;
  request aw_request;
  request ar_waiting    [$];
  request aw_waiting    [$];
  int     charge_expect;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    bit                last;
  } wbeat_t;

  wbeat_t w_queue   [        $];

  // qos model state
  bit     adm_busy  [NUM_PORTS];
  piece_t adm_piece [NUM_PORTS];
  int     adm_done  [NUM_PORTS];
  int     admit_pct;

  // memory model state
  typedef struct {
    int                ready;
    int                port;
    longint            local_line;
    logic [TAG_W-1:0]  tag;
    logic [SLOT_W-1:0] slot;
  } line_job_t;

  line_job_t read_jobs        [        $];
  line_job_t pull_jobs        [        $];
  line_job_t wack_jobs        [NUM_PORTS] [$];
  line_job_t pull_now;
  bit        pull_pending;
  int        mem_latency_min;
  int        mem_latency_span;

  // lookup model state
  bit        lookup_reply;
  request    lookup_request;
  logic      lookup_epoch;
  int        pend_count       [        2];

  // cycle bookkeeping of the bench process
  bit        pull_issued_last;
  line_job_t pull_job_last;
  int        ret_cycle_last;
  int        ar_cycle_last;
  int        head_cycle_first;
  int        beat_cycles      [        $];

  // knobs the main sequence sets between clock edges, applied by the cycle process
  bit        stop_knob;
  bit        stop_last;
  bit        restart_knob;
  bit        init_knob;
  bit        bench_running;

  // knobs and counters
  int        cycle;
  int        errors;
  bit        random_traffic;
  int        ready_pct;
  int        reads_done;
  int        writes_done;
  int        failed_done;
  int        wraps_done;
  int        logs_seen;
  int        pieces_seen;
  int        splits_seen;
  int        next_stop;
  int        stops_done;

  task automatic fail_check(string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endtask

  // remember a new request's lines for the memory side
  function automatic void register_request(request r);
    wline_t line_expect[MAX_LINES];
    longint address;
    int     index;
    for (int i = 0; i < r.lines; i++) begin
      line_expect[i] = '0;
      if (!r.fail) begin
        host_of_key[key_of_host(r.first_line+i)] = r.first_line + i;
        request_of_line[r.first_line+i] = r;
        if (level_of(key_of_host(r.first_line + i), r.write) > r.level) begin
          r.level = level_of(key_of_host(r.first_line + i), r.write);
        end
      end
      if (!r.fail && !r.write) begin
        r.line_data[i]  = reference_read(r.first_line + i);
        r.line_error[i] = poisoned(key_of_host(r.first_line + i));
      end
    end
    if (!r.write) return;

    // write data, merged per line as the buffer must hold it
    for (int n = 0; n <= int'(r.len); n++) begin
      wbeat_t beat;
      longint size_bytes;
      longint lane_low;
      longint lane_high;
      int     strobe_mode;
      beat.last = (n == int'(r.len));
      for (int w = 0; w < word_count; w++) beat.data[w*32+:32] = $urandom;
      address = beat_address(r, n);
      size_bytes = longint'(1) << r.size;
      lane_low = address & 63;
      lane_high = (address & ~(size_bytes - 1) & 63) + size_bytes;
      if (lane_high > 64) lane_high = 64;
      strobe_mode = $urandom % 10;
      beat.strb   = '0;
      for (longint b = lane_low; b < lane_high; b++) begin
        if (strobe_mode < 7 || (strobe_mode < 9 && ($urandom % 2 == 0))) beat.strb[b] = 1'b1;
      end
      w_queue.push_back(beat);
      if (!r.fail) begin
        index = int'((address >> LINE_OFF_W) - r.first_line);
        for (int b = 0; b < lane_count; b++) begin
          if (beat.strb[b]) begin
            line_expect[index].strb[b] = 1'b1;
            line_expect[index].data[b*8+:8] = beat.data[b*8+:8];
          end
        end
      end
    end
    if (r.fail) return;
    for (int i = 0; i < r.lines; i++) begin
      logic [DATA_W-1:0] merged;
      write_expect[r.first_line+i] = line_expect[i];
      merged = reference_read(r.first_line + i);
      for (int b = 0; b < lane_count; b++) begin
        if (line_expect[i].strb[b]) merged[b*8+:8] = line_expect[i].data[b*8+:8];
      end
      reference[r.first_line+i] = merged;
    end
  endfunction

  function automatic void retire_request(request r);
    for (int i = 0; i < r.lines; i++) begin
      if (r.dec_err != DERR_BURST) line_busy.delete(r.first_line + i);
      if (!r.fail) begin
        host_of_key.delete(key_of_host(r.first_line + i));
        request_of_line.delete(r.first_line + i);
        write_expect.delete(r.first_line + i);
      end
    end
    for (int i = 0; i < outstanding.size(); i++) begin
      if (outstanding[i] == r) begin
        outstanding.delete(i);
        break;
      end
    end
  endfunction

  // handshake bookkeeping
  function automatic void accepted(request r);
    register_request(r);
    outstanding.push_back(r);
    if (r.write) write_pending[int'(r.id)].push_back(r);
    else read_pending[int'(r.id)].push_back(r);
    if (r.write) aw_waiting.push_back(r);
    else ar_waiting.push_back(r);
    if (r.burst == AXI_BURST_WRAP && !r.fail) wraps_done++;
  endfunction

  // Allocation order between reads and writes is the design's choice, so the bench takes the
  // direction from the port and checks the request against the front of that channel's queue.
  task automatic allocated(logic write, logic [AXI_ID_W-1:0] id, logic [HADDR_W-1:0] addr,
                           logic [7:0] len);
    request r;
    if (write ? (aw_waiting.size() == 0) : (ar_waiting.size() == 0)) begin
      fail_check($sformatf("allocation of a %s with none waiting", write ? "write" : "read"));
      return;
    end
    r = write ? aw_waiting.pop_front() : ar_waiting.pop_front();
    if (id !== r.id || addr !== r.addr || len !== r.len) begin
      fail_check($sformatf(
                 "allocated id %0h addr %0h len %0d, model id %0h addr %0h len %0d",
                 id,
                 addr,
                 len,
                 r.id,
                 r.addr,
                 r.len
                 ));
    end
    if (r.dec_err == DERR_NONE) lookup_queue.push_back(r);
    if (r.fail) log_queue.push_back(r);
    charge_expect = r.lines;
  endtask

  // drive every input for this cycle
  task automatic drive_inputs();
    i_stop       = stop_knob;
    i_restart    = restart_knob;
    restart_knob = 0;
    i_init_done  = init_knob;
    // lookup reply from the fixed map
    i_lk_entry   = lookup_reply ? fmap[lookup_request.lx] : fmap_entry_t'($urandom);
    i_lk_epoch   = lookup_reply ? lookup_epoch : 1'($urandom);
    i_lk_ready   = i_init_done && (!random_traffic || ($urandom % 10 != 0));

    // qos: whole pieces, lines in consecutive cycles
    for (int p = 0; p < NUM_PORTS; p++) begin
      i_adm_valid[p] = 1'b0;
      i_adm_last[p]  = 1'b0;
      if (!adm_busy[p] && o_head_valid[p] && !i_stop && (($urandom % 100) < admit_pct)) begin
        adm_busy[p]  = 1;
        adm_piece[p] = o_head[p];
        adm_done[p]  = 0;
      end
      if (adm_busy[p]) begin
        i_adm_valid[p] = 1'b1;
        i_adm_last[p]  = (adm_done[p] + 1 == int'(adm_piece[p].lines));
      end
    end

    // memory: one read line back a cycle, one pull a cycle, one notice per port
    i_ret_valid = 1'b0;
    i_ret = ret_line_t'('0);
    foreach (read_jobs[j]) begin
      if (read_jobs[j].ready <= cycle) begin
        longint key;
        key = mem_key(read_jobs[j].port, read_jobs[j].local_line);
        i_ret_valid = 1'b1;
        i_ret.tag = read_jobs[j].tag;
        i_ret.slot = read_jobs[j].slot;
        i_ret.error = poisoned(key);
        i_ret.level = level_of(key, 1'b0);
        i_ret.data = memory_read(key);
        read_jobs.delete(j);
        break;
      end
    end
    i_pull_valid = 1'b0;
    i_pull_slot  = SLOT_W'($urandom);
    pull_pending = 0;
    foreach (pull_jobs[j]) begin
      if (pull_jobs[j].ready <= cycle) begin
        i_pull_valid = 1'b1;
        i_pull_slot  = pull_jobs[j].slot;
        pull_now     = pull_jobs[j];
        pull_pending = 1;
        pull_jobs.delete(j);
        break;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      i_wack_valid[p] = 1'b0;
      i_wack[p] = wack_t'('0);
      if (wack_jobs[p].size() != 0 && wack_jobs[p][0].ready <= cycle) begin
        i_wack_valid[p] = 1'b1;
        i_wack[p].host  = HOST;
        i_wack[p].tag   = wack_jobs[p][0].tag;
        i_wack[p].slot  = wack_jobs[p][0].slot;
        i_wack[p].level = level_of(mem_key(p, wack_jobs[p][0].local_line), 1'b1);
        if (host_of_key.exists(mem_key(p, wack_jobs[p][0].local_line))) begin
          request_of_line[host_of_key[mem_key(p, wack_jobs[p][0].local_line)]].notices++;
        end
        void'(wack_jobs[p].pop_front());
      end
    end

    // master: address channels hold their request until the handshake
    if (random_traffic && !i_stop) begin
      if (ar_request == null && ($urandom % 100) < 45) ar_request = make_request(1'b0);
      if (aw_request == null && ($urandom % 100) < 35) aw_request = make_request(1'b1);
    end
    i_arvalid = (ar_request != null) && !i_stop;
    if (ar_request != null) begin
      i_arid    = ar_request.id;
      i_araddr  = ar_request.addr;
      i_arlen   = ar_request.len;
      i_arsize  = ar_request.size;
      i_arburst = ar_request.burst;
    end else if (random_traffic) begin
      i_arid    = AXI_ID_W'($urandom);
      i_araddr  = HADDR_W'({$urandom, $urandom});
      i_arlen   = 8'($urandom);
      i_arsize  = 3'($urandom);
      i_arburst = 2'($urandom);
    end
    i_awvalid = (aw_request != null) && !i_stop;
    if (aw_request != null) begin
      i_awid    = aw_request.id;
      i_awaddr  = aw_request.addr;
      i_awlen   = aw_request.len;
      i_awsize  = aw_request.size;
      i_awburst = aw_request.burst;
    end else if (random_traffic) begin
      i_awid    = AXI_ID_W'($urandom);
      i_awaddr  = HADDR_W'({$urandom, $urandom});
      i_awlen   = 8'($urandom);
      i_awsize  = 3'($urandom);
      i_awburst = 2'($urandom);
    end
    i_wvalid = (w_queue.size() != 0) && !i_stop && (($urandom % 100) < 85);
    if (w_queue.size() != 0) begin
      i_wdata = w_queue[0].data;
      i_wstrb = w_queue[0].strb;
      i_wlast = w_queue[0].last;
    end
    i_rready = ($urandom % 100) < ready_pct;
    i_bready = ($urandom % 100) < ready_pct;
    i_bucket_neg = random_traffic && ($urandom % 50 == 0);
  endtask

  // admission inputs end in registers: with this cycle's admission held low, the outputs to QoS
  // and the next state of the request lists and the fence counts come out the same
  typedef struct packed {
    logic [NUM_PORTS-1:0]                    head_valid;
    piece_t [NUM_PORTS-1:0]                  head;
    logic [NUM_PORTS-1:0][QLINES_W-1:0]      queued_lines;
    logic [1:0]                              pend_busy;
    logic [NUM_PORTS-1:0][FRONT_SLOTS-1:0]   front_valid_nxt;
    piece_t [NUM_PORTS-1:0][FRONT_SLOTS-1:0] front_nxt;
    logic [NUM_PORTS-1:0][LINES_W-1:0]       admitted_nxt;
    logic [NUM_PORTS-1:0]                    rest_valid_nxt;
    logic [NUM_PORTS-1:0][TAG_W+1:0]         rest_first_nxt;
    logic [NUM_PORTS-1:0][TAG_W+1:0]         rest_last_nxt;
    logic [NUM_PORTS-1:0][QLINES_W-1:0]      queued_nxt;
    logic [NUM_PORTS-1:0]                    link_write0;
    logic [NUM_PORTS-1:0][TAG_W+1:0]         link_addr0;
    logic [NUM_PORTS-1:0][TAG_W+1:0]         link_data0;
    logic [NUM_PORTS-1:0]                    link_write1;
    logic [NUM_PORTS-1:0][TAG_W+1:0]         link_addr1;
    logic [NUM_PORTS-1:0][TAG_W+1:0]         link_data1;
    logic [1:0][PEND_W-1:0]                  pend_nxt;
  } adm_view_t;

  int adm_checks;

  function automatic adm_view_t adm_view();
    adm_view_t view;
    view.head_valid      = o_head_valid;
    view.head            = o_head;
    view.queued_lines    = o_queued_lines;
    view.pend_busy       = o_pend_busy;
    view.front_valid_nxt = u_dut.u_lists.front_valid_nxt;
    view.front_nxt       = u_dut.u_lists.front_nxt;
    view.admitted_nxt    = u_dut.u_lists.admitted_nxt;
    view.rest_valid_nxt  = u_dut.u_lists.rest_valid_nxt;
    view.rest_first_nxt  = u_dut.u_lists.rest_first_nxt;
    view.rest_last_nxt   = u_dut.u_lists.rest_last_nxt;
    view.queued_nxt      = u_dut.u_lists.queued_nxt;
    view.link_write0     = u_dut.u_lists.link_write0;
    view.link_addr0      = u_dut.u_lists.link_addr0;
    view.link_data0      = u_dut.u_lists.link_data0;
    view.link_write1     = u_dut.u_lists.link_write1;
    view.link_addr1      = u_dut.u_lists.link_addr1;
    view.link_data1      = u_dut.u_lists.link_data1;
    view.pend_nxt        = u_dut.pend_nxt;
    return view;
  endfunction

  task automatic check_adm_registered();
    logic      [NUM_PORTS-1:0] adm_valid;
    logic      [NUM_PORTS-1:0] adm_last;
    adm_view_t                 with_adm;
    if (i_adm_valid == '0) return;
    adm_valid = i_adm_valid;
    adm_last = i_adm_last;
    with_adm = adm_view();
    i_adm_valid = '0;
    i_adm_last = '0;
    #1;
    if (adm_view() !== with_adm) begin
      fail_check($sformatf(
                 "admission %b (last %b) reaches logic before a register", adm_valid, adm_last));
    end
    i_adm_valid = adm_valid;
    i_adm_last  = adm_last;
    #1;
    adm_checks++;
  endtask

  // check what the design shows in this cycle, before the clock edge
  task automatic check_outputs();
    bit busy_expect[2];

    if (!i_init_done && (o_arready || o_awready)) fail_check("ready before initialization");
    if (i_bucket_neg && (o_arready || o_awready)) fail_check("ready while the bucket is negative");
    if (i_stop && (o_arready || o_awready || o_wready || o_rvalid || o_bvalid)) begin
      fail_check("channel active while stopped");
    end

    // fence counts
    for (int e = 0; e < 2; e++) begin
      if (i_stop) begin
        busy_expect[e] = 0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (adm_busy[p] && adm_done[p] > 0 && adm_piece[p].epoch == e[0]) busy_expect[e] = 1;
        end
      end else begin
        busy_expect[e] = (pend_count[e] > 0) || (lookup_reply && (lookup_epoch == e[0]));
      end
      if (o_pend_busy[e] !== busy_expect[e]) begin
        fail_check($sformatf(
                   "pend_busy[%0d] %b, model %b (count %0d)",
                   e,
                   o_pend_busy[e],
                   busy_expect[e],
                   pend_count[e]
                   ));
      end
    end

    // queued lines cover the head
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (o_head_valid[p] && (int'(o_queued_lines[p]) < int'(o_head[p].lines) - adm_done[p])) begin
        fail_check($sformatf("port %0d queued lines %0d below its head", p, o_queued_lines[p]));
      end
    end

    // a stop leaves only the rest of a partly admitted head queued
    if (i_stop && stop_last) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int left;
        left = adm_busy[p] ? int'(adm_piece[p].lines) - adm_done[p] : 0;
        if (int'(o_queued_lines[p]) != left) begin
          fail_check(
              $sformatf(
              "port %0d queued lines %0d while stopped, model %0d", p, o_queued_lines[p], left));
        end
      end
    end

    // lookup in acceptance order
    if (o_lk_valid && i_lk_ready) begin
      if (lookup_queue.size() == 0) begin
        fail_check("lookup without a request");
      end else if (int'(o_lk_lx) != lookup_queue[0].lx) begin
        fail_check($sformatf("lookup lx %0d, model %0d", o_lk_lx, lookup_queue[0].lx));
      end
    end
  endtask

  // update the models with this cycle's handshakes
  task automatic update_models(
      bit ar_hs, bit aw_hs, bit w_hs, bit r_hs, bit b_hs, bit lk_hs, bit pulled,
      line_job_t pull_job, bit log_seen, log_evt_t log_evt, bit charge_seen,
      logic [LINES_W-1:0] charge_lines, bit [NUM_PORTS-1:0] adm, bit [NUM_PORTS-1:0] adm_last_seen,
      piece_t [NUM_PORTS-1:0] heads, logic [AXI_ID_W-1:0] rid, logic [DATA_W-1:0] rdata,
      logic [1:0] rresp, logic rlast, logic [LEVEL_W-1:0] ruser, logic [AXI_ID_W-1:0] bid,
      logic [1:0] bresp, logic [LEVEL_W-1:0] buser, wline_t pull_data, bit lk_reply_now,
      logic lk_epoch_now, bit alloc_seen, logic alloc_write, logic [AXI_ID_W-1:0] alloc_id,
      logic [HADDR_W-1:0] alloc_addr, logic [7:0] alloc_len);
    // charge, one cycle after the allocation
    if (charge_seen) begin
      if (charge_expect < 0) fail_check("charge without a request");
      else if (int'(charge_lines) != charge_expect) begin
        fail_check($sformatf("charge %0d lines, model %0d", charge_lines, charge_expect));
      end
    end else if (charge_expect >= 0) begin
      fail_check("request not charged");
    end
    charge_expect = -1;

    if (ar_hs) begin
      accepted(ar_request);
      ar_request = null;
    end
    if (aw_hs) begin
      accepted(aw_request);
      aw_request = null;
    end
    if (alloc_seen) allocated(alloc_write, alloc_id, alloc_addr, alloc_len);
    if (w_hs) void'(w_queue.pop_front());

    // fence count model: add at the check, take away at admission
    if (lk_reply_now && !i_stop && !lookup_request.fail) begin
      pend_count[lk_epoch_now] += lookup_request.lines;
    end
    lookup_reply = 0;
    if (lk_hs) begin
      lookup_reply   = 1;
      lookup_request = lookup_queue.pop_front();
      lookup_epoch   = map_epoch;
    end

    // admitted lines go to memory
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (adm[p]) begin
        line_job_t job;
        longint    key;
        job.port = p;
        job.local_line = longint'(adm_piece[p].line_addr) + adm_done[p];
        job.tag = adm_piece[p].tag;
        job.slot = adm_piece[p].slot + SLOT_W'(adm_done[p]);
        job.ready = cycle + mem_latency_min + ($urandom % mem_latency_span);
        key = mem_key(p, job.local_line);
        if (!host_of_key.exists(key)) begin
          fail_check($sformatf("port %0d admitted local line %0h of no request", p, job.local_line
                     ));
        end else if (adm_done[p] == 0) begin
          request owner;
          owner = request_of_line[host_of_key[key]];
          if (owner.write != adm_piece[p].write) fail_check("piece of the wrong direction");
          pieces_seen++;
          if (int'(adm_piece[p].lines) < owner.lines) splits_seen++;
        end
        if (!i_stop) pend_count[adm_piece[p].epoch] -= 1;
        if (adm_piece[p].write) pull_jobs.push_back(job);
        else read_jobs.push_back(job);
        adm_done[p]++;
        if (adm_last_seen[p]) adm_busy[p] = 0;
        if (heads[p] != adm_piece[p])
          fail_check($sformatf("port %0d head changed in admission", p));
      end
    end

    // pulled line against what the master wrote
    if (pulled) begin
      longint key;
      longint host_line;
      logic [DATA_W-1:0] merged;
      key = mem_key(pull_job.port, pull_job.local_line);
      if (!host_of_key.exists(key) || !write_expect.exists(host_of_key[key])) begin
        fail_check("pull of a line no write covers");
      end else begin
        wline_t expect_line;
        host_line   = host_of_key[key];
        expect_line = write_expect[host_line];
        if (pull_data.strb !== expect_line.strb) begin
          fail_check($sformatf("pulled strobes %h, model %h", pull_data.strb, expect_line.strb));
        end
        for (int b = 0; b < lane_count; b++) begin
          if (expect_line.strb[b] && (pull_data.data[b*8+:8] !== expect_line.data[b*8+:8])) begin
            fail_check($sformatf("pulled byte %0d of host line %0h wrong", b, host_line));
            break;
          end
        end
      end
      merged = memory_read(key);
      for (int b = 0; b < lane_count; b++) begin
        if (pull_data.strb[b]) merged[b*8+:8] = pull_data.data[b*8+:8];
      end
      memory[key] = merged;
      pull_job.ready = cycle + 1 + ($urandom % 6);
      wack_jobs[pull_job.port].push_back(pull_job);
    end

    // read data
    if (r_hs) begin
      request r;
      if (!read_pending.exists(int'(rid)) || read_pending[int'(rid)].size() == 0) begin
        fail_check($sformatf("read data for id %0h with nothing outstanding", rid));
      end else begin
        longint              address;
        int                  index;
        logic   [DATA_W-1:0] data_expect;
        logic   [       1:0] resp_expect;
        r = read_pending[int'(rid)][0];
        address = beat_address(r, r.beat);
        index = int'((address >> LINE_OFF_W) - r.first_line);
        if (r.fail) begin
          data_expect = '0;
          resp_expect = r.fail_resp;
        end else begin
          data_expect = r.line_data[index];
          resp_expect = r.line_error[index] ? RESP_SLVERR : RESP_OKAY;
        end
        if (rdata !== data_expect) begin
          fail_check($sformatf("read id %0h beat %0d data wrong (addr %0h)", rid, r.beat, r.addr));
        end
        if (rresp !== resp_expect) begin
          fail_check($sformatf(
                     "read id %0h beat %0d resp %0d, model %0d", rid, r.beat, rresp, resp_expect));
        end
        if (rlast !== (r.beat == int'(r.len)))
          fail_check($sformatf("read id %0h rlast wrong", rid));
        if (ruser !== (r.fail ? LEVEL_W'(0) : r.level)) begin
          fail_check($sformatf("read id %0h ruser %0d, model %0d", rid, ruser, r.level));
        end
        r.beat++;
        if (r.beat > int'(r.len)) begin
          void'(read_pending[int'(rid)].pop_front());
          retire_request(r);
          if (r.fail) failed_done++;
          else reads_done++;
        end
      end
    end

    // write responses
    if (b_hs) begin
      request r;
      if (!write_pending.exists(int'(bid)) || write_pending[int'(bid)].size() == 0) begin
        fail_check($sformatf("write response for id %0h with nothing outstanding", bid));
      end else begin
        r = write_pending[int'(bid)].pop_front();
        if (bresp !== (r.fail ? r.fail_resp : RESP_OKAY)) begin
          fail_check($sformatf("write id %0h bresp %0d (addr %0h)", bid, bresp, r.addr));
        end
        if (!r.fail && (r.notices != r.lines)) begin
          fail_check($sformatf(
                     "write id %0h answered after %0d of %0d notices", bid, r.notices, r.lines));
        end
        if (buser !== (r.fail ? LEVEL_W'(0) : r.level)) begin
          fail_check($sformatf("write id %0h buser %0d, model %0d", bid, buser, r.level));
        end
        retire_request(r);
        if (r.fail) failed_done++;
        else writes_done++;
      end
    end

    // log events in acceptance order of the failed requests
    if (log_seen) begin
      logs_seen++;
      if (log_queue.size() == 0) begin
        fail_check("log event with no failed request");
      end else begin
        request r;
        r = log_queue.pop_front();
        if (log_evt.kind !== r.kind || log_evt.host !== HOST || log_evt.port !== '0 ||
            log_evt.id !== r.id || log_evt.addr !== r.addr) begin
          fail_check($sformatf(
                     "log event %p, model kind %0d id %0h addr %0h", log_evt, r.kind, r.id, r.addr
                     ));
        end
      end
    end
  endtask

  // one clock cycle of the whole bench
  task automatic step();
    bit                        ar_hs;
    bit                        aw_hs;
    bit                        w_hs;
    bit                        r_hs;
    bit                        b_hs;
    bit                        lk_hs;
    bit                        pulled;
    line_job_t                 pull_job;
    bit                        log_seen;
    log_evt_t                  log_evt;
    bit                        charge_seen;
    logic      [  LINES_W-1:0] charge_lines;
    bit        [NUM_PORTS-1:0] adm;
    bit        [NUM_PORTS-1:0] adm_last_seen;
    piece_t    [NUM_PORTS-1:0] heads;
    bit                        lk_reply_now;
    logic                      lk_epoch_now;
    bit                        pull_issued;
    line_job_t                 pull_issue_job;
    bit                        alloc_seen;
    logic                      alloc_write;
    logic      [ AXI_ID_W-1:0] alloc_id;
    logic      [  HADDR_W-1:0] alloc_addr;
    logic      [          7:0] alloc_len;

    drive_inputs();
    pull_issued    = pull_pending;
    pull_issue_job = pull_now;
    pull_pending   = 0;
    #1;
    check_adm_registered();
    check_outputs();
    ar_hs         = i_arvalid && o_arready;
    aw_hs         = i_awvalid && o_awready;
    w_hs          = i_wvalid && o_wready;
    r_hs          = o_rvalid && i_rready;
    b_hs          = o_bvalid && i_bready;
    lk_hs         = o_lk_valid && i_lk_ready;
    log_seen      = o_log_valid;
    log_evt       = o_log_evt;
    charge_seen   = o_charge_valid;
    charge_lines  = o_charge_lines;
    adm           = i_adm_valid;
    adm_last_seen = i_adm_last;
    heads         = o_head;
    lk_reply_now  = lookup_reply;
    lk_epoch_now  = lookup_epoch;
    pulled        = pull_issued_last;
    pull_job      = pull_job_last;
    alloc_seen    = u_dut.accept_valid;
    alloc_write   = u_dut.accept_write;
    alloc_id      = u_dut.accept_id;
    alloc_addr    = u_dut.accept_addr;
    alloc_len     = u_dut.accept_len;
    if (i_ret_valid) ret_cycle_last = cycle;
    if (r_hs) beat_cycles.push_back(cycle);
    if (ar_hs) ar_cycle_last = cycle;
    if (head_cycle_first < 0 && o_head_valid != '0) head_cycle_first = cycle;
    update_models(ar_hs, aw_hs, w_hs, r_hs, b_hs, lk_hs, pulled, pull_job, log_seen, log_evt,
                  charge_seen, charge_lines, adm, adm_last_seen, heads, o_rid, o_rdata, o_rresp,
                  o_rlast, o_ruser, o_bid, o_bresp, o_buser, o_pull_data, lk_reply_now,
                  lk_epoch_now, alloc_seen, alloc_write, alloc_id, alloc_addr, alloc_len);
    pull_issued_last = pull_issued;
    pull_job_last    = pull_issue_job;
    stop_last        = i_stop;
    @(posedge i_clk);
    #1;
    cycle++;
    if (random_traffic && ($urandom % 3000 == 0)) map_epoch = !map_epoch;
  endtask


  // nothing left anywhere
  function automatic bit quiet();
    bit idle;
    idle = (read_jobs.size() == 0) && (pull_jobs.size() == 0) && !pull_issued_last;
    for (int p = 0; p < NUM_PORTS; p++) idle = idle && !adm_busy[p] && (wack_jobs[p].size() == 0);
    return idle;
  endfunction

  function automatic bit all_answered();
    return (outstanding.size() == 0) && (ar_request == null) && (aw_request == null) &&
        (w_queue.size() == 0);
  endfunction

  // unloaded latency of one read: head at cycle 7, data the cycle after the return
  task automatic latency_read(logic [2:0] size, logic [7:0] len, int line_offset);
    request r;
    int     ar_cycle;
    int     head_cycle;
    r = new();
    r.write = 1'b0;
    r.id = 8'h42;
    r.size = size;
    r.len = len;
    r.burst = AXI_BURST_INCR;
    r.addr  = HADDR_W'((longint'(WIN_UNIT) << UNIT_SHIFT) + (longint'(2) << EXT_LOG) +
                       (longint'(line_offset) << LINE_OFF_W));
    classify(r);
    ar_request       = r;
    ar_cycle_last    = -1;
    head_cycle_first = -1;
    ret_cycle_last   = -1;
    mem_latency_min  = 5;
    mem_latency_span = 1;
    beat_cycles.delete();
    repeat (60) @(posedge i_clk);
    ar_cycle   = ar_cycle_last;
    head_cycle = head_cycle_first;
    if (head_cycle - ar_cycle != 7) begin
      fail_check(
          $sformatf(
          "unloaded read reached its head register %0d cycles after AR", head_cycle - ar_cycle));
    end
    if (beat_cycles.size() != int'(len) + 1) begin
      fail_check($sformatf("unloaded read returned %0d beats", beat_cycles.size()));
    end else begin
      if (r.lines == 1 && beat_cycles[0] - ret_cycle_last != 1) begin
        fail_check(
            $sformatf(
            "single-line read valid %0d cycles after its return", beat_cycles[0] - ret_cycle_last));
      end
      if (beat_cycles[$] - beat_cycles[0] != int'(len)) begin
        fail_check($sformatf("read beats spread over %0d cycles", beat_cycles[$] - beat_cycles[0]));
      end
    end
  endtask

  // burst rules worked by hand, alternately as a read and a write at an idle port
  typedef struct {
    longint     page_offset;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    bit         fails;
    int         lines;
  } burst_case_t;

  task automatic burst_cases();
    burst_case_t cases[$];
    request      r;
    cases = '{
        '{12'h000, 8'd0, 3'd6, AXI_BURST_FIXED, 1, 1},  // fixed
        '{12'h000, 8'd1, 3'd2, 2'b11, 1, 1},  // reserved burst type
        '{12'h000, 8'd0, 3'd7, AXI_BURST_INCR, 1, 1},  // beat of 128 bytes
        '{12'h000, 8'd3, 3'd6, AXI_BURST_INCR, 0, 4},  // 256 bytes aligned
        '{12'h000, 8'd4, 3'd6, AXI_BURST_INCR, 1, 1},  // 320 bytes
        '{12'h000, 8'd255, 3'd0, AXI_BURST_INCR, 0, 4},  // 256 single-byte beats
        '{12'h000, 8'd255, 3'd1, AXI_BURST_INCR, 1, 1},  // 512 bytes
        '{12'h020, 8'd7, 3'd5, AXI_BURST_INCR, 0, 5},  // unaligned narrow 256 bytes, five lines
        '{12'hf00, 8'd3, 3'd6, AXI_BURST_INCR, 0, 4},  // ends on the last byte of the page
        '{12'hfc0, 8'd1, 3'd6, AXI_BURST_INCR, 1, 1},  // crosses a 4 KiB page
        '{12'hff8, 8'd1, 3'd3, AXI_BURST_INCR, 1, 1},  // crosses a 4 KiB page with narrow beats
        '{12'hffe, 8'd0, 3'd2, AXI_BURST_INCR, 0, 1},  // unaligned narrow beat inside the page
        '{12'h003, 8'd3, 3'd0, AXI_BURST_INCR, 0, 1},  // byte beats
        '{12'h000, 8'd0, 3'd6, AXI_BURST_WRAP, 1, 1},  // wrap of one beat
        '{12'h000, 8'd2, 3'd6, AXI_BURST_WRAP, 1, 1},  // wrap of three beats
        '{12'h000, 8'd4, 3'd4, AXI_BURST_WRAP, 1, 1},  // wrap of five beats
        '{12'h010, 8'd15, 3'd6, AXI_BURST_WRAP, 1, 1},  // wrap of 1 KiB
        '{12'h038, 8'd7, 3'd3, AXI_BURST_WRAP, 0, 1},  // wrap of 64 bytes
        '{12'h030, 8'd1, 3'd4, AXI_BURST_WRAP, 0, 1},  // wrap of 32 bytes
        '{12'h0c0, 8'd3, 3'd6, AXI_BURST_WRAP, 0, 4},  // wrap of 256 bytes from its third line
        '{12'hff0, 8'd15, 3'd4, AXI_BURST_WRAP, 0, 4},  // wrap of 256 bytes at the page end
        '{12'h060, 8'd7, 3'd5, AXI_BURST_WRAP, 0, 4},  // wrap of 256 bytes with 32-byte beats
        '{12'h002, 8'd3, 3'd2, AXI_BURST_WRAP, 1, 1},  // unaligned wrap
        '{12'h044, 8'd1, 3'd3, AXI_BURST_WRAP, 1, 1}  // unaligned wrap
    };
    foreach (cases[i]) begin
      r = new();
      r.write = 1'(i % 2);
      r.id = 8'h42;
      r.len = cases[i].len;
      r.size = cases[i].size;
      r.burst = cases[i].burst;
      r.addr = HADDR_W'((longint'(WIN_UNIT) << UNIT_SHIFT) + (longint'(2) << EXT_LOG) +
                        longint'(4096) + cases[i].page_offset);
      classify(r);
      if ((r.dec_err == DERR_BURST) != cases[i].fails || r.lines != cases[i].lines) begin
        fail_check($sformatf("reference disagrees with burst case %0d", i));
      end
      if (r.write) aw_request = r;
      else ar_request = r;
      @(posedge i_clk);
      for (int k = 0; k < DRAIN_LIMIT && !(all_answered() && quiet()); k++) @(posedge i_clk);
      if (!all_answered()) fail_check($sformatf("burst case %0d never answered", i));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = DEFAULT_SEED;
    void'($urandom(seed));

    errors = 0;
    cycle = 0;
    reads_done = 0;
    writes_done = 0;
    failed_done = 0;
    wraps_done = 0;
    logs_seen = 0;
    pieces_seen = 0;
    splits_seen = 0;
    stops_done = 0;
    adm_checks = 0;
    charge_expect = -1;
    bench_running = 0;
    lookup_reply = 0;
    pend_count[0] = 0;
    pend_count[1] = 0;
    map_epoch = 1'b0;
    pull_pending = 0;
    pull_issued_last = 0;
    ar_request = null;
    aw_request = null;
    random_traffic = 0;
    ready_pct = 100;
    admit_pct = 100;
    mem_latency_min = 5;
    mem_latency_span = 1;
    for (int p = 0; p < NUM_PORTS; p++) adm_busy[p] = 0;

    // configuration: one window at 256 MiB, 64 KiB extents, four ports with the fold on
    i_win = '0;
    i_win[0].enable = 1'b1;
    i_win[0].base = UNIT_W'(WIN_UNIT);
    i_win[0].size = UNIT_W'(1);
    i_win[0].gran_log = 4'd8;
    i_chan.ports_log = 2'(PORTS_LOG);
    i_chan.gran_log = 4'(CHAN_GRAN_LINES_LOG + LINE_OFF_W);
    i_chan.fold = 1'b1;
    for (int lx = 0; lx < FMAP_ENTRIES; lx++) begin
      fmap[lx] = '0;
      if (lx < MAPPED_LX) begin
        fmap[lx].valid = 1'b1;
        fmap[lx].rw = (lx % 4) != 3;
        fmap[lx].owner = 1'b1;
        fmap[lx].dx = DX_W'(37 * lx + 5);
      end
    end

    i_rst_n = 1'b0;
    i_init_done = 1'b0;
    i_stop = 1'b0;
    i_restart = 1'b0;
    init_knob = 0;
    stop_knob = 0;
    stop_last = 0;
    restart_knob = 0;
    i_arvalid = 1'b0;
    i_awvalid = 1'b0;
    i_wvalid = 1'b0;
    repeat (3) @(posedge i_clk);
    #1 i_rst_n = 1'b1;

    // nothing is accepted before initialization
    ar_request = make_request(1'b0);
    bench_running = 1;
    repeat (INIT_CYCLES) @(posedge i_clk);
    init_knob = 1;
    while (!all_answered()) @(posedge i_clk);

    // unloaded latency
    latency_read(3'd6, 8'd0, 3);
    latency_read(3'd4, 8'd3, 9);
    latency_read(3'd6, 8'd3, 17);
    burst_cases();

    // random traffic with back-pressure, a stop in the middle
    random_traffic = 1;
    ready_pct = 80;
    admit_pct = 60;
    mem_latency_min = 3;
    mem_latency_span = 40;
    next_stop = FIRST_STOP;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      bit partial;
      partial = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (adm_busy[p] && (adm_done[p] >= 1) && (adm_done[p] + 1 < int'(adm_piece[p].lines))) begin
          partial = 1;
        end
      end
      if (c >= next_stop && partial) begin
        next_stop = c + STOP_SPACING;
        stops_done++;
        // the link drops: everything unadmitted goes, admitted lines finish at memory
        stop_knob  = 1;
        ar_request = null;
        aw_request = null;
        ar_waiting.delete();
        aw_waiting.delete();
        w_queue.delete();
        @(posedge i_clk);
        for (int k = 0; k < DRAIN_LIMIT && !quiet(); k++) @(posedge i_clk);
        repeat (4) @(posedge i_clk);
        if (o_pend_busy != 2'b00) fail_check("fence count busy after the drop");
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (o_head_valid[p] || o_queued_lines[p] != '0) fail_check("queue left after the drop");
        end
        restart_knob = 1;
        repeat (2) @(posedge i_clk);
        stop_knob = 0;

        // dropped writes may or may not have reached memory
        foreach (outstanding[i]) begin
          for (int l = 0; l < outstanding[i].lines; l++) begin
            longint host_line;
            host_line = outstanding[i].first_line + l;
            if (!outstanding[i].fail) reference[host_line] = memory_read(key_of_host(host_line));
          end
        end
        outstanding.delete();
        read_pending.delete();
        write_pending.delete();
        lookup_queue.delete();
        log_queue.delete();
        line_busy.delete();
        host_of_key.delete();
        request_of_line.delete();
        write_expect.delete();
        lookup_reply  = 0;
        pend_count[0] = 0;
        pend_count[1] = 0;
      end
      @(posedge i_clk);
    end

    // drain
    random_traffic = 0;
    ready_pct = 100;
    admit_pct = 100;
    for (int k = 0; k < DRAIN_LIMIT && !(all_answered() && quiet()); k++) @(posedge i_clk);
    repeat (10) @(posedge i_clk);
    if (!all_answered()) fail_check($sformatf("%0d requests never answered", outstanding.size()));
    if (o_pend_busy != 2'b00) fail_check("fence count busy at the end");
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (o_head_valid[p] || o_queued_lines[p] != '0) fail_check("queue left at the end");
    end
    if (log_queue.size() != 0) fail_check("failed request without a log event");

    if (reads_done < 1000 || writes_done < 1000 || failed_done < 100 || wraps_done < 50 ||
        splits_seen < 20 || stops_done < 2 || adm_checks < ADM_CHECKS_MIN) begin
      fail_check($sformatf(
                 "coverage: reads %0d writes %0d failed %0d wraps %0d splits %0d admissions %0d",
                 reads_done,
                 writes_done,
                 failed_done,
                 wraps_done,
                 splits_seen,
                 adm_checks
                 ));
    end

    if ($test$plusargs("stats")) begin
      $display(
          "stats: cycles %0d reads %0d writes %0d failed %0d wraps %0d logs %0d pieces %0d splits %0d stops %0d admissions %0d",
          cycle, reads_done, writes_done, failed_done, wraps_done, logs_seen, pieces_seen,
          splits_seen, stops_done, adm_checks);
    end
    if (errors != 0) $fatal(1, "FAIL clm_host_port_tb: %0d errors", errors);
    $display("PASS clm_host_port_tb");
    $finish;
  end

  // the one process that runs the bench cycle by cycle
  initial begin
    wait (bench_running);
    forever step();
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "FAIL clm_host_port_tb: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
