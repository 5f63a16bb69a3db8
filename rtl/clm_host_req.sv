module clm_host_req
  import clm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // axi address channels
    input  logic                i_awvalid,
    output logic                o_awready,
    input  logic [AXI_ID_W-1:0] i_awid,
    input  logic [ HADDR_W-1:0] i_awaddr,
    input  logic [         7:0] i_awlen,
    input  logic [         2:0] i_awsize,
    input  logic [         1:0] i_awburst,
    input  logic                i_arvalid,
    output logic                o_arready,
    input  logic [AXI_ID_W-1:0] i_arid,
    input  logic [ HADDR_W-1:0] i_araddr,
    input  logic [         7:0] i_arlen,
    input  logic [         2:0] i_arsize,
    input  logic [         1:0] i_arburst,

    input logic i_init_done,
    input logic i_stop,
    input logic i_bucket_neg,
    input logic i_decode_ready,

    // allocated request, cycle 1
    output logic                o_accept_valid,
    output logic                o_accept_write,
    output logic [   TAG_W-1:0] o_accept_tag,
    output logic [  SLOT_W-1:0] o_accept_slot,
    output logic [ LINES_W-1:0] o_accept_lines,
    output logic                o_accept_burst_error,
    output logic [AXI_ID_W-1:0] o_accept_id,
    output logic [ HADDR_W-1:0] o_accept_addr,
    output logic [         7:0] o_accept_len,
    output logic [         2:0] o_accept_size,
    output logic [         1:0] o_accept_burst,

    // token bucket, one cycle after the allocation
    output logic               o_charge_valid,
    output logic [LINES_W-1:0] o_charge_lines,

    // tags and slots given back
    input logic             i_read_tag_free_valid,
    input logic [TAG_W-1:0] i_read_tag_free,
    input logic             i_write_tag_free_valid,
    input logic [TAG_W-1:0] i_write_tag_free,
    input logic [SLOTS-1:0] i_read_slot_free,
    input logic [SLOTS-1:0] i_write_slot_free
);

  localparam int PAGE_LOG = 12;
  localparam int SPAN_W = 15;
  localparam int DIRS = 2;

  typedef enum logic {
    TURN_READ  = 1'b0,
    TURN_WRITE = 1'b1
  } turn_e;

  // bit n: n + 1 free slots start at this position
  typedef logic [MAX_LINES-1:0] runs_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [HADDR_W-1:0]  addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
  } request_t;

  localparam int REQUEST_W = $bits(request_t);

  turn_e                              turn_r;
  logic     [   TAGS-1:0]             read_tags_free_r;
  logic     [   TAGS-1:0]             write_tags_free_r;
  logic     [   DIRS-1:0][ SLOTS-1:0] slots_free_r;
  runs_t    [   DIRS-1:0][ SLOTS-1:0] runs_r;
  logic     [   DIRS-1:0][SLOT_W-1:0] next_slot_r;
  logic                               charge_valid_r;
  logic     [LINES_W-1:0]             charge_lines_r;

  // input registers
  // Ready is the state of the skid register, gated by initialization, the stop and the token
  // bucket, so no AR or AW payload reaches a ready output. A stop drops the waiting requests.
  logic                               open;
  logic                               input_rst_n;
  logic                               read_in_ready;
  logic                               write_in_ready;
  request_t                           read_in;
  request_t                           write_in;
  logic                               read_head_valid;
  logic                               write_head_valid;
  request_t                           read_head;
  request_t                           write_head;
  logic                               read_pop;
  logic                               write_pop;

  assign open = i_init_done && !i_stop && !i_bucket_neg;
  assign input_rst_n = i_rst_n && !i_stop;
  assign o_arready = read_in_ready && open;
  assign o_awready = write_in_ready && open;

  assign read_in = '{
          id: i_arid,
          addr: i_araddr,
          len: i_arlen,
          size: i_arsize,
          burst: i_arburst
      };

  assign write_in = '{
          id: i_awid,
          addr: i_awaddr,
          len: i_awlen,
          size: i_awsize,
          burst: i_awburst
      };

  clm_skid #(
      .WIDTH(REQUEST_W)
  ) u_read_in (
      .i_clk  (i_clk),
      .i_rst_n(input_rst_n),
      .i_valid(i_arvalid && open),
      .o_ready(read_in_ready),
      .i_data (read_in),
      .o_valid(read_head_valid),
      .i_ready(read_pop),
      .o_data (read_head)
  );

  clm_skid #(
      .WIDTH(REQUEST_W)
  ) u_write_in (
      .i_clk  (i_clk),
      .i_rst_n(input_rst_n),
      .i_valid(i_awvalid && open),
      .o_ready(write_in_ready),
      .i_data (write_in),
      .o_valid(write_head_valid),
      .i_ready(write_pop),
      .o_data (write_head)
  );

  // the other channel has the turn after every cycle in which this one was chosen
  turn_e    sel;
  turn_e    turn_nxt;
  logic     request_valid;
  request_t request;

  always_comb begin
    if (read_head_valid && write_head_valid) sel = turn_r;
    else if (write_head_valid) sel = TURN_WRITE;
    else if (read_head_valid) sel = TURN_READ;
    else sel = turn_r;
    turn_nxt = (sel == TURN_WRITE) ? TURN_READ : TURN_WRITE;

    request_valid = (sel == TURN_WRITE) ? write_head_valid : read_head_valid;
    request = (sel == TURN_WRITE) ? write_head : read_head;
  end

  logic [HADDR_W-1:0] addr;
  logic [        7:0] len;
  logic [        2:0] size;
  logic [        1:0] burst;

  assign addr  = request.addr;
  assign len   = request.len;
  assign size  = request.size;
  assign burst = request.burst;

  // burst shape, also taken by the decode stage
  logic  [         6:0] size_mask;
  logic  [  SPAN_W-1:0] span;
  logic                 size_ok;
  logic                 wrap;
  logic                 wrap_len_ok;
  logic                 wrap_unaligned;
  logic  [PAGE_LOG-1:0] burst_base;
  logic                 page_cross;
  logic                 burst_error;
  logic  [ LINES_W-1:0] lines;
  runs_t                lines_onehot;

  always_comb begin
    size_mask = ~(7'h7f << size);
    span = (SPAN_W'(len) << size) | SPAN_W'(size_mask);
    size_ok = (size <= 3'd6) && (span[SPAN_W-1:8] == '0);
    wrap = (burst == AXI_BURST_WRAP);
    wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    wrap_unaligned = ((addr[6:0] & size_mask) != '0);
    burst_base = addr[PAGE_LOG-1:0] & ~(wrap ? span[PAGE_LOG-1:0] : PAGE_LOG'(size_mask));
    page_cross = ((((SPAN_W + 1)'(burst_base) + {1'b0, span}) >> PAGE_LOG) != '0);
    burst_error = !size_ok || (burst == AXI_BURST_FIXED) || (burst == 2'b11) ||
        (wrap && (!wrap_len_ok || wrap_unaligned)) || ((burst == AXI_BURST_INCR) && page_cross);

    // a failed burst keeps one slot, which it never writes
    lines = burst_error ? LINES_W'(1) :
        LINES_W'((({3'b0, burst_base[LINE_OFF_W-1:0]} + span[8:0]) >> LINE_OFF_W) + 9'd1);
    for (int n = 0; n < MAX_LINES; n++) begin
      lines_onehot[n] = (lines == LINES_W'(n + 1));
    end
  end

  // room at the next slot of the chosen channel
  logic  [  TAGS-1:0] tags_free;
  logic  [ SLOTS-1:0] slots_free;
  runs_t [ SLOTS-1:0] runs;
  logic  [SLOT_W-1:0] slot;
  runs_t              runs_at_slot;
  logic               room;

  always_comb begin
    tags_free    = (sel == TURN_WRITE) ? write_tags_free_r : read_tags_free_r;
    slots_free   = slots_free_r[sel];
    runs         = runs_r[sel];
    slot         = next_slot_r[sel];
    runs_at_slot = runs[slot];
    room         = (tags_free != '0) && ((runs_at_slot & lines_onehot) != '0);
  end

  logic read_accept;
  logic write_accept;

  assign read_accept  = request_valid && room && open && i_decode_ready && (sel == TURN_READ);
  assign write_accept = request_valid && room && open && i_decode_ready && (sel == TURN_WRITE);
  assign read_pop     = read_accept;
  assign write_pop    = write_accept;

  // first free tag
  logic [TAG_W-1:0] tag;

  always_comb begin
    tag = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (tags_free[t]) tag = TAG_W'(t);
    end
  end

  // slots of the request from the next slot on, modulo the buffer size
  logic  [SLOTS-1:0] slot_onehot;
  runs_t [SLOTS-1:0] slot_reach;
  logic  [SLOTS-1:0] slot_mask;

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      slot_onehot[j] = (slot == SLOT_W'(j));
    end
    for (int j = 0; j < SLOTS; j++) begin
      slot_reach[j][0] = slot_onehot[j];
      for (int n = 1; n < MAX_LINES; n++) begin
        slot_reach[j][n] = slot_reach[j][n-1] || slot_onehot[(j+SLOTS-n)%SLOTS];
      end
      slot_mask[j] = ((slot_reach[j] & lines_onehot) != '0);
    end
  end

  // allocated request
  assign o_accept_valid       = read_accept || write_accept;
  assign o_accept_write       = (sel == TURN_WRITE);
  assign o_accept_tag         = tag;
  assign o_accept_slot        = slot;
  assign o_accept_lines       = lines;
  assign o_accept_burst_error = burst_error;
  assign o_accept_id          = request.id;
  assign o_accept_addr        = addr;
  assign o_accept_len         = len;
  assign o_accept_size        = size;
  assign o_accept_burst       = burst;

  // first run of each length at or after the next slot, wrapping past the last slot
  logic  [    SLOTS-1:0]             ahead;
  runs_t                             run_found;
  logic  [MAX_LINES-1:0][SLOT_W-1:0] run_start;

  function automatic logic [SLOT_W-1:0] first_set(input logic [SLOTS-1:0] vector);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int j = SLOTS - 1; j >= 0; j--) begin
      if (vector[j]) index = SLOT_W'(j);
    end
    return index;
  endfunction

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      ahead[j] = (SLOT_W'(j) >= slot);
    end
    for (int n = 0; n < MAX_LINES; n++) begin
      logic [SLOTS-1:0] starts;
      logic [SLOTS-1:0] starts_ahead;
      for (int j = 0; j < SLOTS; j++) begin
        starts[j] = runs[j][n];
      end
      starts_ahead = starts & ahead;
      run_found[n] = (starts != '0);
      run_start[n] = (starts_ahead != '0) ? first_set(starts_ahead) : first_set(starts);
    end
  end

  // Slots come back out of order, so a single-line request moves the next slot straight on to
  // the first free one after it, and the following request loses no cycle on a slot still in
  // use. The search ends MAX_LINES short of a full turn, so that no run at the new slot reaches
  // the slot taken in this cycle, which the runs show as free for one more cycle.
  logic [DIRS-1:0][ SLOTS-1:0] free_ahead;
  logic [DIRS-1:0][ SLOTS-1:0] free_wrapped;
  logic [DIRS-1:0]             skip_found;
  logic [DIRS-1:0][SLOT_W-1:0] skip_slot;

  always_comb begin
    for (int d = 0; d < DIRS; d++) begin
      for (int j = 0; j < SLOTS; j++) begin
        logic [SLOT_W-1:0] offset;
        offset = SLOT_W'(j) - next_slot_r[d];
        free_wrapped[d][j] = slots_free_r[d][j] && (offset != '0) &&
            (32'(offset) <= SLOTS - MAX_LINES);
        free_ahead[d][j] = free_wrapped[d][j] && (SLOT_W'(j) > next_slot_r[d]);
      end
      skip_found[d] = (free_wrapped[d] != '0);
      skip_slot[d]  = (free_ahead[d] != '0) ? first_set(free_ahead[d]) : first_set(free_wrapped[d]);
    end
  end

  // the next slot moves past an allocated request, on to the first run that fits a waiting one,
  // or while idle on to the first of the longest runs
  logic [MAX_LINES-1:0][SLOT_W-1:0] slot_after;
  logic [   SLOT_W-1:0]             slot_nxt;

  always_comb begin
    for (int n = 0; n < MAX_LINES; n++) begin
      slot_after[n] = slot + SLOT_W'(n + 1);
    end
    slot_nxt = slot;
    if (o_accept_valid) begin
      for (int n = 0; n < MAX_LINES; n++) begin
        if (lines_onehot[n]) slot_nxt = slot_after[n];
      end
      if (lines_onehot[0] && skip_found[sel]) slot_nxt = skip_slot[sel];
    end else if (request_valid) begin
      for (int n = 0; n < MAX_LINES; n++) begin
        if (lines_onehot[n] && run_found[n]) slot_nxt = run_start[n];
      end
    end else begin
      for (int n = 0; n < MAX_LINES; n++) begin
        if (run_found[n]) slot_nxt = run_start[n];
      end
    end
  end

  // The runs lag the free mask by one cycle. This is safe at the next slot, because slots
  // taken in the previous cycle lie at most a turn less MAX_LINES behind it, and a freed slot
  // only shows a cycle later.
  runs_t [DIRS-1:0][SLOTS-1:0] runs_nxt;

  always_comb begin
    for (int d = 0; d < DIRS; d++) begin
      for (int j = 0; j < SLOTS; j++) begin
        runs_nxt[d][j][0] = slots_free_r[d][j];
        for (int n = 1; n < MAX_LINES; n++) begin
          runs_nxt[d][j][n] = runs_nxt[d][j][n-1] && slots_free_r[d][(j+n)%SLOTS];
        end
      end
    end
  end

  // free tags and slots
  logic [ TAGS-1:0] read_tag_taken;
  logic [ TAGS-1:0] write_tag_taken;
  logic [ TAGS-1:0] read_tag_given;
  logic [ TAGS-1:0] write_tag_given;
  logic [SLOTS-1:0] read_slots_taken;
  logic [SLOTS-1:0] write_slots_taken;

  always_comb begin
    read_tag_taken  = '0;
    write_tag_taken = '0;
    read_tag_given  = '0;
    write_tag_given = '0;
    if (read_accept) read_tag_taken[tag] = 1'b1;
    if (write_accept) write_tag_taken[tag] = 1'b1;
    if (i_read_tag_free_valid) read_tag_given[i_read_tag_free] = 1'b1;
    if (i_write_tag_free_valid) write_tag_given[i_write_tag_free] = 1'b1;
    read_slots_taken  = read_accept ? slot_mask : '0;
    write_slots_taken = write_accept ? slot_mask : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r            <= TURN_READ;
      read_tags_free_r  <= '1;
      write_tags_free_r <= '1;
      slots_free_r      <= '1;
      runs_r            <= '1;
      next_slot_r       <= '0;
      charge_valid_r    <= 1'b0;
      charge_lines_r    <= '0;
    end else begin
      turn_r <= turn_nxt;
      read_tags_free_r <= (read_tags_free_r & ~read_tag_taken) | read_tag_given;
      write_tags_free_r <= (write_tags_free_r & ~write_tag_taken) | write_tag_given;
      slots_free_r[TURN_READ] <= (slots_free_r[TURN_READ] & ~read_slots_taken) | i_read_slot_free;
      slots_free_r[TURN_WRITE] <= (slots_free_r[TURN_WRITE] & ~write_slots_taken) | i_write_slot_free;
      runs_r <= runs_nxt;
      next_slot_r[sel] <= slot_nxt;
      charge_valid_r <= o_accept_valid;
      charge_lines_r <= lines;
    end
  end

  assign o_charge_valid = charge_valid_r;
  assign o_charge_lines = charge_lines_r;

`ifndef SYNTHESIS
  a_slots_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_accept_valid |-> ((slot_mask & ~slots_free) == '0))
  else $error("clm_host_req: allocated request on a slot in use");

  a_lines_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_accept_valid |-> (lines inside {[1 : MAX_LINES]}));

  a_read_tag_given_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_tag_free_valid |-> !read_tags_free_r[i_read_tag_free])
  else $error("clm_host_req: read tag given back twice");

  a_write_tag_given_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_tag_free_valid |-> !write_tags_free_r[i_write_tag_free])
  else $error("clm_host_req: write tag given back twice");

  a_read_slot_given_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_read_slot_free & slots_free_r[TURN_READ]) == '0)
  else $error("clm_host_req: reorder slot given back twice");

  a_no_accept_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept_valid |-> open && i_decode_ready);

  // a stop or a negative bucket can take ready away from an idle channel, nothing else can
  a_read_ready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arready && !i_arvalid |=> o_arready || i_stop || i_bucket_neg)
  else $error("clm_host_req: ARREADY dropped without a handshake");

  a_write_ready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awready && !i_awvalid |=> o_awready || i_stop || i_bucket_neg)
  else $error("clm_host_req: AWREADY dropped without a handshake");

  a_write_slot_given_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_write_slot_free & slots_free_r[TURN_WRITE]) == '0)
  else $error("clm_host_req: write buffer slot given back twice");
`endif

endmodule
