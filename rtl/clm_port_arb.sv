module clm_port_arb
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // configuration, and the quota limit table a cycle ahead of i_qos
    input qos_cfg_t [NUM_HOSTS-1:0]                              i_qos,
    input logic     [NUM_HOSTS-1:0][LINE_COUNTS-1:0][ROOM_W-1:0] i_quota_limit,
    input logic     [  SHARE_W-1:0]                              i_zero_share,
    input logic     [NUM_HOSTS-1:0]                              i_stop,
    input logic     [NUM_HOSTS-1:0]                              i_epoch,
    input logic     [NUM_HOSTS-1:0]                              i_fence_pending,
    input logic     [  LEVEL_W-1:0]                              i_level,

    // queue heads
    input  logic   [NUM_HOSTS-1:0] i_head_valid,
    input  piece_t [NUM_HOSTS-1:0] i_head,
    output logic   [NUM_HOSTS-1:0] o_adm_valid,
    output logic   [NUM_HOSTS-1:0] o_adm_last,

    // tracker state
    input logic [TRK_CNT_W-1:0]                i_trk_free,
    input logic [NUM_HOSTS-1:0][TRK_CNT_W-1:0] i_trk_occ,

    // admission
    output logic      o_alloc_valid,
    output line_req_t o_alloc,

    // maintenance
    input  logic               i_zero_valid,
    input  logic [LINE_AW-1:0] i_zero_line,
    output logic               o_zero_grant,
    input  logic               i_zero_active,
    input  logic [ HOST_W-1:0] i_zero_host
);

  localparam int DEFICIT_W = WEIGHT_W + 4;
  localparam int HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int SHARE_BUCKET_W = SHARE_W;
  localparam logic [SHARE_BUCKET_W-1:0] SHARE_LINE = SHARE_BUCKET_W'(256);

  // deficit options of the next cycle
  localparam int TAKE_NOW = 0;
  localparam int TAKE_REFILL = 1;
  localparam int TAKE_CLIP = 2;
  localparam int TAKE_QUANTUM = 3;
  localparam int TAKES = 4;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic signed [ROOM_W-1:0] room_t;

  localparam deficit_t DEFICIT_FLOOR = -deficit_t'(MAX_LINES - 1);
  localparam deficit_t QUANTUM_RESET = deficit_t'({WEIGHT_RESET, 2'b00});

  // quota fit table, indexed by the low bits of the occupancy and the head's line count
  localparam int PHASE_W = 2;
  localparam int PHASES = 2 ** PHASE_W;
  localparam int FREES_MAX = 2;

  typedef logic [PHASES-1:0][LINE_COUNTS-1:0] fit_table_t;

  // Entry [v][l] is set when l lines fit the quota in the next cycle, given that the next
  // occupancy ends in v. The occupancy rises only by this cycle's own line and falls by at most
  // two frees, so its low bits tell how many were freed. A larger fall is taken as two, which
  // errs towards no fit.
  function automatic fit_table_t fit_table(input logic [TRK_CNT_W-1:0] occ, input logic own,
                                           input quota_limit_t limit);
    logic [LINE_COUNTS-1:0] room;
    logic [    PHASE_W-1:0] freed;
    for (int i = 0; i < LINE_COUNTS; i++) room[i] = (room_t'(occ) <= room_t'(limit[i]));
    fit_table = '0;
    for (int v = 0; v < PHASES; v++) begin
      freed = occ[PHASE_W-1:0] + PHASE_W'(own) - PHASE_W'(v);
      if (freed > PHASE_W'(FREES_MAX)) freed = PHASE_W'(FREES_MAX);
      for (int l = 1; l <= MAX_LINES; l++) begin
        fit_table[v][l] = room[l+int'(own)-int'(freed)+LIMIT_OFFSET];
      end
    end
  endfunction

  localparam fit_table_t FIT_RESET = fit_table('0, 1'b0, quota_limits(QOS_RESET.quota));

  // deficit state
  deficit_t                      deficit_r           [NUM_HOSTS];
  deficit_t                      deficit_nxt         [NUM_HOSTS];
  deficit_t                      deficit_now         [NUM_HOSTS];
  deficit_t                      deficit_refill      [NUM_HOSTS];
  deficit_t                      pending_charge      [NUM_HOSTS];
  deficit_t                      quantum_r           [NUM_HOSTS];
  deficit_t                      quantum_nxt         [NUM_HOSTS];
  logic                          charge_valid_r;
  logic     [        HOST_W-1:0] charge_host_r;
  logic     [       LINES_W-1:0] charge_lines_r;
  logic                          charge_valid_nxt;
  logic     [        HOST_W-1:0] charge_host_nxt;
  logic     [       LINES_W-1:0] charge_lines_nxt;

  // deficit signs, kept in registers so that arbitration starts from flops
  logic     [     NUM_HOSTS-1:0] positive_r;
  logic     [     NUM_HOSTS-1:0] positive_nxt;
  logic     [     NUM_HOSTS-1:0] refill_positive_r;
  logic     [     NUM_HOSTS-1:0] refill_positive_nxt;

  // round-robin position
  logic     [     NUM_HOSTS-1:0] mask_r;
  logic     [     NUM_HOSTS-1:0] mask_nxt;

  // maintenance share bucket
  logic     [SHARE_BUCKET_W-1:0] share_bucket_r;
  logic     [SHARE_BUCKET_W-1:0] share_bucket_nxt;
  logic     [  SHARE_BUCKET_W:0] share_sum;

  // piece in progress
  logic                          busy_r;
  logic     [        HOST_W-1:0] cur_host_r;
  logic                          cur_write_r;
  logic                          cur_epoch_r;
  logic     [         TAG_W-1:0] cur_tag_r;
  logic     [        SLOT_W-1:0] cur_slot_r;
  logic     [       LINE_AW-1:0] cur_line_r;
  logic     [       LINES_W-1:0] cur_offset_r;
  logic     [       LINES_W-1:0] cur_last_r;
  logic                          busy_nxt;
  logic     [        HOST_W-1:0] cur_host_nxt;
  logic                          cur_write_nxt;
  logic                          cur_epoch_nxt;
  logic     [         TAG_W-1:0] cur_tag_nxt;
  logic     [        SLOT_W-1:0] cur_slot_nxt;
  logic     [       LINE_AW-1:0] cur_line_nxt;
  logic     [       LINES_W-1:0] cur_offset_nxt;
  logic     [       LINES_W-1:0] cur_last_nxt;
  logic                          cur_final;

  // head classification
  logic     [     NUM_HOSTS-1:0] head_live;
  logic     [     NUM_HOSTS-1:0] quota_fit;
  logic     [     NUM_HOSTS-1:0] free_fit;
  logic     [     NUM_HOSTS-1:0] old_epoch;
  logic     [     NUM_HOSTS-1:0] boosted;
  logic     [     NUM_HOSTS-1:0] zero_turn;
  logic     [     NUM_HOSTS-1:0] work;
  logic     [     NUM_HOSTS-1:0] turn_fit;
  logic     [     NUM_HOSTS-1:0] head_single;

  // round selection
  logic     [     NUM_HOSTS-1:0] refilled_r;
  logic     [     NUM_HOSTS-1:0] refilled_nxt;
  logic     [     NUM_HOSTS-1:0] joinable;
  logic     [     NUM_HOSTS-1:0] in_round;
  logic     [     NUM_HOSTS-1:0] next_round;
  logic                          new_round;
  logic                          double_refill;
  logic     [     NUM_HOSTS-1:0] round_eligible;
  logic     [     NUM_HOSTS-1:0] refill_eligible;
  logic     [     NUM_HOSTS-1:0] pick;
  logic     [        HOST_W-1:0] pick_idx;
  logic                          pick_valid;
  logic                          pick_zero;
  logic                          pick_fit;
  logic     [       LINES_W-1:0] pick_lines;
  logic     [     NUM_HOSTS-1:0] granted;

  // fence boost
  logic     [     NUM_HOSTS-1:0] boost_grant;
  logic     [    HOST_IDX_W-1:0] boost_idx;
  logic                          boost_valid;
  logic                          boost_fit;

  // decision
  logic                          free_any;
  logic                          maint_first;
  logic                          round_step;
  logic                          start_boost;
  logic                          start_drr;
  logic                          hold_drr;
  logic                          start_zero_turn;
  logic                          start_host;
  logic                          grant_maint;
  logic     [        HOST_W-1:0] start_idx;
  piece_t                        start_piece;
  logic     [     NUM_HOSTS-1:0] piece_onehot;
  logic                          offer_open;
  piece_t   [     NUM_HOSTS-1:0] offer;
  logic     [     NUM_HOSTS-1:0] offer_maint;
  logic     [     NUM_HOSTS-1:0] offer_fit;
  logic     [     NUM_HOSTS-1:0] adm_start;
  logic                          alloc_start;
  logic                          start_maint;
  logic     [        HOST_W-1:0] offer_idx;
  logic     [     NUM_HOSTS-1:0] cur_onehot;

  // hosts ahead of each host in round-robin order, those at or above the position first and
  // each part by index
  function automatic logic [NUM_HOSTS-1:0][NUM_HOSTS-1:0] rr_ahead(
      input logic [NUM_HOSTS-1:0] mask);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int j = 0; j < NUM_HOSTS; j++) begin
        rr_ahead[h][j] = (mask[j] && !mask[h]) || ((mask[j] == mask[h]) && (j < h));
      end
    end
  endfunction

  // first requester in a given order, checked host by host against the hosts ahead of it
  function automatic logic [NUM_HOSTS-1:0] first_pick(
      input logic [NUM_HOSTS-1:0] request, input logic [NUM_HOSTS-1:0][NUM_HOSTS-1:0] ahead);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      first_pick[h] = request[h] && ((request & ahead[h]) == '0);
    end
  endfunction

  assign free_any = (i_trk_free != '0);

  // quota fit prepared a cycle ahead from this cycle's occupancy and own lines, so that only a
  // table lookup by the head's line count is left for the grant
  fit_table_t [NUM_HOSTS-1:0] fit_r;
  fit_table_t [NUM_HOSTS-1:0] fit_nxt;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_fit
    fit_table_t fit_idle;
    fit_table_t fit_own;
    assign fit_idle   = fit_table(i_trk_occ[h], 1'b0, i_quota_limit[h]);
    assign fit_own    = fit_table(i_trk_occ[h], 1'b1, i_quota_limit[h]);
    assign fit_nxt[h] = o_adm_valid[h] ? fit_own : fit_idle;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int h = 0; h < NUM_HOSTS; h++) fit_r[h] <= FIT_RESET;
    end else begin
      fit_r <= fit_nxt;
    end
  end

  // weight zero counts as one so that every host keeps a turn
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_quantum
    logic [WEIGHT_W-1:0] weight;
    assign weight         = (i_qos[h].weight == '0) ? WEIGHT_W'(1) : i_qos[h].weight;
    assign quantum_nxt[h] = deficit_t'({weight, 2'b00});
  end

  // the charge of a grant lands a cycle later, so the arithmetic folds it in as an operand
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_deficit
    assign pending_charge[h] = (charge_valid_r && (charge_host_r == HOST_W'(h)))
        ? deficit_t'(charge_lines_r) : '0;
    assign deficit_now[h] = deficit_r[h] - pending_charge[h];
    assign deficit_refill[h] = deficit_r[h] + quantum_r[h] - pending_charge[h];
  end

  // head eligibility
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_head
    assign head_live[h]   = i_head_valid[h] && !i_stop[h];
    assign quota_fit[h]   = fit_r[h][i_trk_occ[h][PHASE_W-1:0]][i_head[h].lines];
    assign free_fit[h]    = (TRK_CNT_W'(i_head[h].lines) <= i_trk_free);
    assign old_epoch[h]   = i_fence_pending[h] && (i_head[h].epoch != i_epoch[h]);
    assign boosted[h]     = head_live[h] && quota_fit[h] && old_epoch[h];
    assign zero_turn[h]   = i_zero_active && i_zero_valid && (i_zero_host == HOST_W'(h));
    assign work[h]        = (head_live[h] && quota_fit[h] && !old_epoch[h]) || zero_turn[h];
    assign turn_fit[h]    = zero_turn[h] ? free_any : free_fit[h];
    assign head_single[h] = (i_head[h].lines == LINES_W'(1));
  end

  logic [NUM_HOSTS-1:0][NUM_HOSTS-1:0] mask_ahead;
  logic [NUM_HOSTS-1:0][NUM_HOSTS-1:0] beats;

  // a host that finds work after its round began joins that round once
  assign joinable        = work & ~refilled_r & refill_positive_r;
  assign in_round        = (work & positive_r) | joinable;
  assign next_round      = work & refill_positive_r;
  assign new_round       = (in_round == '0);
  assign double_refill   = new_round && (next_round == '0);

  // Hosts are ranked by registers alone: one that can work in the current round, then one that
  // the next refill makes positive, then the rest, each class in round-robin order. A round is
  // tried in that order, so one search over the work vector gives the pick, without waiting
  // for new_round.
  assign round_eligible  = positive_r | (~refilled_r & refill_positive_r);
  assign refill_eligible = refill_positive_r & ~round_eligible;
  assign mask_ahead      = rr_ahead(mask_r);

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int j = 0; j < NUM_HOSTS; j++) begin
        if (round_eligible[j] != round_eligible[h]) begin
          beats[h][j] = round_eligible[j];
        end else if (refill_eligible[j] != refill_eligible[h]) begin
          beats[h][j] = refill_eligible[j];
        end else begin
          beats[h][j] = mask_ahead[h][j];
        end
      end
    end
  end

  assign pick       = first_pick(work, beats);
  assign pick_fit   = ((pick & turn_fit) != '0);
  assign pick_zero  = ((pick & zero_turn) != '0);
  assign pick_valid = (work != '0);

  // one-hot selects are written as and-or trees
  always_comb begin
    pick_idx   = '0;
    pick_lines = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      pick_idx   = pick_idx | (pick[h] ? HOST_W'(h) : '0);
      pick_lines = pick_lines | (pick[h] ? i_head[h].lines : '0);
    end
  end

  // old-epoch heads of a fencing host, in their own round-robin order
  clm_rr_arb #(
      .N(NUM_HOSTS)
  ) u_boost_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (boosted),
      .i_update   (start_boost),
      .o_grant    (boost_grant),
      .o_grant_idx(boost_idx),
      .o_valid    (boost_valid)
  );

  assign boost_fit       = ((boost_grant & free_fit) != '0);

  // priority: share bucket, fence boost, round-robin turn
  assign maint_first     = !busy_r && share_bucket_r[SHARE_BUCKET_W-1] && i_zero_valid && free_any;
  assign start_boost     = !busy_r && !maint_first && boost_valid && boost_fit;
  assign round_step      = !busy_r && !maint_first && !boost_valid;
  assign start_drr       = round_step && pick_valid && pick_fit;
  assign hold_drr        = round_step && pick_valid && !pick_fit;
  // a picked zero-fill turn fits whenever a tracker entry is free
  assign start_zero_turn = round_step && pick_zero && free_any;
  assign start_host      = start_boost || (start_drr && !pick_zero);
  assign grant_maint     = maint_first || start_zero_turn;

  assign start_idx       = start_boost ? HOST_W'(boost_idx) : pick_idx;

  // The data select follows the boost grant whenever a boosted head waits, else the pick, and
  // equals the started host whenever a piece starts. The admissions and the allocation valid
  // are formed host by host from the select and each host's fit, and the bucket and a piece in
  // progress close the offer only at the output, so the outputs do not wait for the start
  // decision. A zero-fill turn offers the zero line in place of the host's head.
  assign piece_onehot    = boost_valid ? boost_grant : pick;
  assign offer_open      = !busy_r && !maint_first;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      offer_maint[h] = !boost_valid && zero_turn[h];
      offer_fit[h]   = offer_maint[h] ? free_any : free_fit[h];
      adm_start[h]   = offer_open && piece_onehot[h] && free_fit[h] && !offer_maint[h];
      offer[h]       = i_head[h];
      if (offer_maint[h]) begin
        offer[h]           = '0;
        offer[h].write     = 1'b1;
        offer[h].line_addr = i_zero_line;
      end
    end
  end

  assign alloc_start = offer_open && ((piece_onehot & offer_fit) != '0);

  always_comb begin
    start_piece = '0;
    start_maint = 1'b0;
    offer_idx   = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      start_piece = start_piece | (piece_onehot[h] ? offer[h] : '0);
      start_maint = start_maint | (piece_onehot[h] && offer_maint[h]);
      offer_idx   = offer_idx | (piece_onehot[h] ? HOST_W'(h) : '0);
    end
  end

  // deficit update, a late joiner takes its quantum with its first grant
  assign granted = start_drr ? pick : '0;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_update
    deficit_t             option           [TAKES];
    deficit_t             option_refill    [TAKES];
    deficit_t             charge_amount;
    logic     [TAKES-1:0] take;
    logic     [TAKES-1:0] positive_free;
    logic     [TAKES-1:0] positive_charged;
    logic     [TAKES-1:0] refill_free;
    logic     [TAKES-1:0] refill_charged;

    assign option[TAKE_NOW]     = deficit_now[h];
    assign option[TAKE_REFILL]  = deficit_refill[h];
    assign option[TAKE_CLIP]    = positive_r[h] ? '0 : deficit_now[h];
    assign option[TAKE_QUANTUM] = quantum_r[h];

    always_comb begin
      take = '0;
      if (round_step && new_round) begin
        if (!work[h]) begin
          take[TAKE_CLIP] = 1'b1;
        end else if (double_refill) begin
          take[TAKE_QUANTUM] = 1'b1;
        end else begin
          take[TAKE_REFILL] = 1'b1;
        end
      end else if (granted[h] && joinable[h]) begin
        take[TAKE_REFILL] = 1'b1;
      end else begin
        take[TAKE_NOW] = 1'b1;
      end
    end

    // signs of every option with and without this cycle's charge, ahead of the choice
    assign charge_amount               = zero_turn[h] ? deficit_t'(1) : deficit_t'(i_head[h].lines);

    // the clipped option is zero or the current deficit, so it reuses their sums
    assign option_refill[TAKE_NOW]     = deficit_now[h] + quantum_nxt[h];
    assign option_refill[TAKE_REFILL]  = deficit_refill[h] + quantum_nxt[h];
    assign option_refill[TAKE_CLIP]    = positive_r[h] ? quantum_nxt[h] : option_refill[TAKE_NOW];
    assign option_refill[TAKE_QUANTUM] = quantum_r[h] + quantum_nxt[h];

    for (genvar k = 0; k < TAKES; k++) begin : g_option
      assign positive_free[k]    = (option[k] > 0);
      assign positive_charged[k] = (option[k] > charge_amount);
      assign refill_free[k]      = (option_refill[k] > 0);
      assign refill_charged[k]   = (option_refill[k] > charge_amount);
    end

    always_comb begin
      deficit_nxt[h] = '0;
      for (int k = 0; k < TAKES; k++) begin
        if (take[k]) deficit_nxt[h] = option[k];
      end
    end

    assign positive_nxt[h] = granted[h] ? ((take & positive_charged) != '0)
        : ((take & positive_free) != '0);
    assign refill_positive_nxt[h] = granted[h] ? ((take & refill_charged) != '0)
        : ((take & refill_free) != '0);
    assign refilled_nxt[h] = (round_step && new_round) ? work[h] : (refilled_r[h] || granted[h]);
  end

  // charge applied next cycle
  assign charge_valid_nxt = start_drr;
  assign charge_host_nxt  = pick_idx;
  assign charge_lines_nxt = pick_zero ? LINES_W'(1) : pick_lines;

  // pointer moves past a winner, or onto a held host
  always_comb begin
    mask_nxt = mask_r;
    if (start_drr) begin
      mask_nxt = ~((pick << 1) - 1'b1);
    end else if (hold_drr) begin
      mask_nxt = ~(pick - 1'b1);
    end
  end

  // share bucket, charged before the refill
  // The bucket keeps what is left over a line after a grant and saturates at its width, so a
  // share that does not divide 256 still gives share/256 of the cycles and not one grant in
  // every ceil(256/share).
  assign share_sum = (SHARE_BUCKET_W + 1)'(share_bucket_r) + (SHARE_BUCKET_W + 1)'(i_zero_share)
      - (maint_first ? (SHARE_BUCKET_W + 1)'(SHARE_LINE) : '0);
  assign share_bucket_nxt = share_sum[SHARE_BUCKET_W] ? '1 : share_sum[SHARE_BUCKET_W-1:0];

  // piece progress
  assign cur_final = (cur_offset_r == cur_last_r);

  always_comb begin
    busy_nxt       = busy_r;
    cur_host_nxt   = cur_host_r;
    cur_write_nxt  = cur_write_r;
    cur_epoch_nxt  = cur_epoch_r;
    cur_tag_nxt    = cur_tag_r;
    cur_slot_nxt   = cur_slot_r;
    cur_line_nxt   = cur_line_r;
    cur_offset_nxt = cur_offset_r;
    cur_last_nxt   = cur_last_r;
    if (busy_r) begin
      busy_nxt       = !cur_final;
      cur_offset_nxt = cur_offset_r + 1'b1;
    end else if (start_host) begin
      busy_nxt       = (start_piece.lines > LINES_W'(1));
      cur_host_nxt   = start_idx;
      cur_write_nxt  = start_piece.write;
      cur_epoch_nxt  = start_piece.epoch;
      cur_tag_nxt    = start_piece.tag;
      cur_slot_nxt   = start_piece.slot;
      cur_line_nxt   = start_piece.line_addr;
      cur_offset_nxt = LINES_W'(1);
      cur_last_nxt   = start_piece.lines - 1'b1;
    end
  end

  // outputs
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      cur_onehot[h] = (cur_host_r == HOST_W'(h));
    end
  end

  // the piece in progress, the share bucket's zero line and the select are merged by or
  line_req_t held_line;
  line_req_t bucket_line;
  line_req_t offer_line;

  always_comb begin
    held_line   = '0;
    bucket_line = '0;
    if (busy_r) begin
      held_line.write     = cur_write_r;
      held_line.host      = cur_host_r;
      held_line.epoch     = cur_epoch_r;
      held_line.tag       = cur_tag_r;
      held_line.slot      = cur_slot_r + SLOT_W'(cur_offset_r);
      held_line.line_addr = cur_line_r + LINE_AW'(cur_offset_r);
    end
    if (maint_first) begin
      bucket_line.maint     = 1'b1;
      bucket_line.write     = 1'b1;
      bucket_line.host      = i_zero_host;
      bucket_line.line_addr = i_zero_line;
    end
    offer_line = '0;
    if (offer_open) begin
      offer_line.maint     = start_maint;
      offer_line.write     = start_piece.write;
      offer_line.host      = offer_idx;
      offer_line.epoch     = start_piece.epoch;
      offer_line.tag       = start_piece.tag;
      offer_line.slot      = start_piece.slot;
      offer_line.line_addr = start_piece.line_addr;
    end
  end

  always_comb begin
    o_alloc_valid = busy_r || maint_first || alloc_start;
    o_alloc       = held_line | bucket_line | offer_line;
    o_alloc.level = i_level;
  end

  always_comb begin
    if (busy_r) begin
      o_adm_valid = cur_onehot;
      o_adm_last  = cur_final ? cur_onehot : '0;
    end else begin
      o_adm_valid = adm_start;
      o_adm_last  = adm_start & head_single;
    end
  end

  assign o_zero_grant = grant_maint;

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r         <= '{default: '0};
      quantum_r         <= '{default: QUANTUM_RESET};
      positive_r        <= '0;
      refill_positive_r <= '1;
      refilled_r        <= '0;
      charge_valid_r    <= 1'b0;
      charge_host_r     <= '0;
      charge_lines_r    <= '0;
      mask_r            <= '1;
      share_bucket_r    <= '0;
      busy_r            <= 1'b0;
      cur_host_r        <= '0;
      cur_offset_r      <= '0;
      cur_last_r        <= '0;
    end else begin
      deficit_r         <= deficit_nxt;
      quantum_r         <= quantum_nxt;
      positive_r        <= positive_nxt;
      refill_positive_r <= refill_positive_nxt;
      refilled_r        <= refilled_nxt;
      charge_valid_r    <= charge_valid_nxt;
      charge_host_r     <= charge_host_nxt;
      charge_lines_r    <= charge_lines_nxt;
      mask_r            <= mask_nxt;
      share_bucket_r    <= share_bucket_nxt;
      busy_r            <= busy_nxt;
      cur_host_r        <= cur_host_nxt;
      cur_offset_r      <= cur_offset_nxt;
      cur_last_r        <= cur_last_nxt;
    end
  end

  // piece fields are only read while busy_r is set
  always_ff @(posedge i_clk) begin
    cur_write_r <= cur_write_nxt;
    cur_epoch_r <= cur_epoch_nxt;
    cur_tag_r   <= cur_tag_nxt;
    cur_slot_r  <= cur_slot_nxt;
    cur_line_r  <= cur_line_nxt;
  end

`ifndef SYNTHESIS
  logic [QUOTA_W-1:0] quota_at_start_r;
  logic               piece_open;

  assign piece_open = (o_adm_valid != '0) && (o_adm_last == '0);

  always_ff @(posedge i_clk) begin
    if (!busy_r && start_host) quota_at_start_r <= i_qos[start_idx[HOST_IDX_W-1:0]].quota;
  end

  a_alloc_has_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> free_any)
  else $error("clm_port_arb: allocation without a free tracker");
  a_start_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start_host |-> ((piece_onehot & ~(quota_fit & free_fit)) == '0))
  else $error("clm_port_arb: piece started without room");
  a_line_within_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r |-> (i_trk_occ[cur_host_r[HOST_IDX_W-1:0]] < TRK_CNT_W'(quota_at_start_r)))
  else $error("clm_port_arb: host over its quota");
  a_held_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r |-> ((cur_onehot & ~i_head_valid) == '0))
  else $error("clm_port_arb: head dropped during a piece");
  a_no_stopped_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start_host |-> ((piece_onehot & i_stop) == '0));
  a_adm_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_adm_valid));
  a_last_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_adm_last & ~o_adm_valid) == '0);
  a_adm_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) piece_open |=> $stable(o_adm_valid));
  a_zero_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_zero_grant |-> i_zero_valid);
  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_zero_grant && (o_adm_valid != '0)));
  a_head_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start_host |-> (start_piece.lines != '0)
                   && (start_piece.lines <= LINES_W'(MAX_LINES)));
  a_positive_refilled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (positive_r & ~refilled_r) == '0);

  // the ranked pick against the round tried set by set, and the host-by-host outputs against
  // the start decision
  logic [NUM_HOSTS-1:0] round_pick;

  always_comb begin
    if (!new_round) begin
      round_pick = first_pick(in_round, mask_ahead);
    end else if (!double_refill) begin
      round_pick = first_pick(next_round, mask_ahead);
    end else begin
      round_pick = first_pick(work, mask_ahead);
    end
  end

  a_pick_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick == round_pick)
  else $error("clm_port_arb: pick differs from the round order");
  a_adm_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !busy_r |-> (o_adm_valid == (start_host ? piece_onehot : '0)));
  a_alloc_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_alloc_valid == (busy_r || grant_maint || start_host));

  // quota fit table against the direct compare, exact after at most two frees and never looser
  logic [NUM_HOSTS-1:0][TRK_CNT_W-1:0] occ_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_expect_r <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        occ_expect_r[h] <= i_trk_occ[h] + TRK_CNT_W'(o_adm_valid[h]);
      end
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_fit_checks
    logic [PHASE_W-1:0] phase;
    logic               few_frees;

    assign phase     = i_trk_occ[h][PHASE_W-1:0];
    assign few_frees = ((occ_expect_r[h] - i_trk_occ[h]) <= TRK_CNT_W'(FREES_MAX));

    a_occupancy_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trk_occ[h] <= occ_expect_r[h])
    else $error("clm_port_arb: occupancy rose without an admitted line");

    for (genvar l = 1; l <= MAX_LINES; l++) begin : g_lines
      logic direct;

      assign direct = ((room_t'(i_trk_occ[h]) + room_t'(l)) <= room_t'(i_qos[h].quota));

      a_fit_safe :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) fit_r[h][phase][l] |-> direct)
      else $error("clm_port_arb: quota fit looser than the quota");
      a_fit_exact :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       few_frees |-> (fit_r[h][phase][l] == direct))
      else $error("clm_port_arb: quota fit differs from the quota compare");
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_deficit_checks
    a_deficit_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) deficit_now[h] >= DEFICIT_FLOOR)
    else $error("clm_port_arb: deficit below its floor");
    a_positive_sign :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     positive_r[h] == (deficit_r[h] > pending_charge[h]));
    a_refill_positive_sign :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     refill_positive_r[h] == (deficit_refill[h] > 0));
    a_double_refill_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     round_step && double_refill && work[h] |-> deficit_refill[h] == '0);
  end

  // a piece started before the stop has its last line admitted by the fourth stopped cycle
  logic [NUM_HOSTS-1:0][LINES_W-1:0] stop_age_r;
  logic [NUM_HOSTS-1:0]              stop_tail_over;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_age_r <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (!i_stop[h]) begin
          stop_age_r[h] <= '0;
        end else if (stop_age_r[h] < LINES_W'(MAX_LINES - 1)) begin
          stop_age_r[h] <= stop_age_r[h] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      stop_tail_over[h] = i_stop[h] && (stop_age_r[h] == LINES_W'(MAX_LINES - 1));
    end
  end

  a_stopped_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_adm_valid & stop_tail_over) == '0)
  else $error("clm_port_arb: line of a stopped host admitted four cycles after the stop");
`endif

endmodule
