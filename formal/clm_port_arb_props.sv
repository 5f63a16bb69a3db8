module clm_port_arb_props
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 4,
    localparam int HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1,
    localparam int FREES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input qos_cfg_t [NUM_HOSTS-1:0] i_qos,
    input logic     [  SHARE_W-1:0] i_zero_share,
    input logic     [NUM_HOSTS-1:0] i_stop,
    input logic     [NUM_HOSTS-1:0] i_epoch,
    input logic     [NUM_HOSTS-1:0] i_fence_pending,
    input logic     [  LEVEL_W-1:0] i_level,

    input logic   [NUM_HOSTS-1:0] i_head_valid,
    input piece_t [NUM_HOSTS-1:0] i_head,

    input logic               i_zero_valid,
    input logic [LINE_AW-1:0] i_zero_line,
    input logic               i_zero_active,
    input logic [ HOST_W-1:0] i_zero_host,

    // tracker entries freed in this cycle
    input logic [FREES-1:0]             i_free_valid,
    input logic [FREES-1:0]             i_free_maint,
    input logic [FREES-1:0][HOST_W-1:0] i_free_host
);

  logic      [NUM_HOSTS-1:0]                              adm_valid;
  logic      [NUM_HOSTS-1:0]                              adm_last;
  logic                                                   alloc_valid;
  line_req_t                                              alloc;
  logic                                                   zero_grant;

  // tracker counts, registered as the tracker keeps them
  logic      [TRK_CNT_W-1:0]                              free;
  logic      [NUM_HOSTS-1:0][  TRK_CNT_W-1:0]             occ_r;
  logic      [TRK_CNT_W-1:0]                              maint_r;

  // quota limits as the QoS unit computes them
  logic      [NUM_HOSTS-1:0][LINE_COUNTS-1:0][ROOM_W-1:0] quota_limit;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) quota_limit[h] = quota_limits(i_qos[h].quota);
  end

  clm_port_arb #(
      .NUM_HOSTS(NUM_HOSTS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_qos          (i_qos),
      .i_quota_limit  (quota_limit),
      .i_zero_share   (i_zero_share),
      .i_stop         (i_stop),
      .i_epoch        (i_epoch),
      .i_fence_pending(i_fence_pending),
      .i_level        (i_level),
      .i_head_valid   (i_head_valid),
      .i_head         (i_head),
      .o_adm_valid    (adm_valid),
      .o_adm_last     (adm_last),
      .i_trk_free     (free),
      .i_trk_occ      (occ_r),
      .o_alloc_valid  (alloc_valid),
      .o_alloc        (alloc),
      .i_zero_valid   (i_zero_valid),
      .i_zero_line    (i_zero_line),
      .o_zero_grant   (zero_grant),
      .i_zero_active  (i_zero_active),
      .i_zero_host    (i_zero_host)
  );

  // tracker model
  logic [NUM_HOSTS-1:0][TRK_CNT_W-1:0] occ_nxt;
  logic [TRK_CNT_W-1:0]                maint_nxt;
  logic                                frees_ok;

  always_comb begin
    occ_nxt   = occ_r;
    maint_nxt = maint_r;
    if (alloc_valid) begin
      if (alloc.maint) begin
        maint_nxt = maint_nxt + 1'b1;
      end else begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          if (alloc.host == HOST_W'(h)) occ_nxt[h] = occ_nxt[h] + 1'b1;
        end
      end
    end
    frees_ok = 1'b1;
    for (int f = 0; f < FREES; f++) begin
      if (i_free_valid[f]) begin
        if (i_free_maint[f]) begin
          if (maint_r == '0) frees_ok = 1'b0;
          maint_nxt = maint_nxt - 1'b1;
        end else begin
          if (32'(i_free_host[f]) >= NUM_HOSTS) frees_ok = 1'b0;
          for (int h = 0; h < NUM_HOSTS; h++) begin
            if (i_free_host[f] == HOST_W'(h)) begin
              if (occ_r[h] == '0) frees_ok = 1'b0;
              occ_nxt[h] = occ_nxt[h] - 1'b1;
            end
          end
        end
      end
    end
    // two frees of one kind need two entries of that kind
    if ((i_free_valid == '1) && (i_free_maint == '1) && (maint_r < TRK_CNT_W'(2))) frees_ok = 1'b0;
    if ((i_free_valid == '1) && (i_free_maint == '0) && (i_free_host[0] == i_free_host[1]) &&
        (occ_r[i_free_host[0][HOST_IDX_W-1:0]] < TRK_CNT_W'(2)))
      frees_ok = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r   <= '0;
      maint_r <= '0;
    end else begin
      occ_r   <= occ_nxt;
      maint_r <= maint_nxt;
    end
  end

  // free entries follow from the entries in use
  logic [TRK_CNT_W+4:0] in_use;

  always_comb begin
    in_use = (TRK_CNT_W + 5)'(maint_r);
    for (int h = 0; h < NUM_HOSTS; h++) in_use = in_use + (TRK_CNT_W + 5)'(occ_r[h]);
  end

  assign free = TRK_CNT_W'(TRK_ENTRIES) - TRK_CNT_W'(in_use);

  // piece being admitted: host, lines so far and the head it came from
  logic                       open_r;
  logic      [HOST_IDX_W-1:0] open_host_r;
  logic      [   LINES_W-1:0] open_count_r;
  piece_t                     open_head_r;
  logic                       adm_any;
  logic      [HOST_IDX_W-1:0] adm_host;
  piece_t                     adm_head;
  logic      [   LINES_W-1:0] adm_offset;
  logic                       adm_final;
  line_req_t                  adm_expect;

  always_comb begin
    adm_any  = (adm_valid != '0);
    adm_host = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (adm_valid[h]) adm_host = HOST_IDX_W'(h);
    end
    adm_head             = open_r ? open_head_r : i_head[adm_host];
    adm_offset           = open_r ? open_count_r : '0;
    adm_final            = (adm_offset == adm_head.lines - 1'b1);
    adm_expect           = '0;
    adm_expect.write     = adm_head.write;
    adm_expect.host      = HOST_W'(adm_host);
    adm_expect.epoch     = adm_head.epoch;
    adm_expect.tag       = adm_head.tag;
    adm_expect.slot      = adm_head.slot + SLOT_W'(adm_offset);
    adm_expect.line_addr = adm_head.line_addr + LINE_AW'(adm_offset);
    adm_expect.level     = i_level;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (adm_any) begin
      open_r <= !adm_final;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adm_any) begin
      open_host_r  <= adm_host;
      open_count_r <= adm_offset + 1'b1;
      open_head_r  <= adm_head;
    end
  end

  logic adm_single;
  logic adm_ok;
  logic piece_kept;
  logic zero_ok;

  assign adm_single = ((adm_valid & (adm_valid - 1'b1)) == '0) && !(zero_grant && adm_any);
  assign adm_ok = !adm_any || ((adm_last == adm_valid) == adm_final) &&
      ((adm_last & ~adm_valid) == '0) && alloc_valid && (alloc == adm_expect) &&
      (open_r || !i_stop[adm_host]);
  assign piece_kept = !open_r || (adm_valid == (NUM_HOSTS'(1) << open_host_r));
  assign zero_ok = !zero_grant || (i_zero_valid && alloc_valid && alloc.maint && alloc.write &&
                                   (alloc.line_addr == i_zero_line));

  // quota of the allocated host
  logic [  QUOTA_W-1:0] alloc_quota;
  logic [TRK_CNT_W-1:0] alloc_occ;

  always_comb begin
    alloc_quota = '0;
    alloc_occ   = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (alloc.host == HOST_W'(h)) begin
        alloc_quota = i_qos[h].quota;
        alloc_occ   = occ_r[h];
      end
    end
  end

  // legal heads and quotas
  logic [NUM_HOSTS-1:0] head_lines_ok;
  logic [NUM_HOSTS-1:0] quota_ok;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      head_lines_ok[h] = (i_head[h].lines != '0) && (i_head[h].lines <= LINES_W'(MAX_LINES));
      quota_ok[h] = (i_qos[h].quota >= QUOTA_MIN);
    end
  end

  // inputs as last seen
  qos_cfg_t [NUM_HOSTS-1:0] qos_r;
  logic     [NUM_HOSTS-1:0] head_valid_r;
  piece_t   [NUM_HOSTS-1:0] head_r;
  logic     [NUM_HOSTS-1:0] head_held;

  always_ff @(posedge i_clk) begin
    qos_r        <= i_qos;
    head_valid_r <= i_head_valid;
    head_r       <= i_head;
  end

  // a partly admitted head stays as it is until its last line
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      head_held[h] = !(open_r && (open_host_r == HOST_IDX_W'(h))) ||
          (i_head_valid[h] && (i_head[h] == head_r[h]) && head_valid_r[h]);
    end
  end

  // arbiter state against the model, for the induction lemmas
  logic lemma_piece;
  logic [LINES_W-1:0] remaining;

  assign remaining = open_head_r.lines - open_count_r;
  assign lemma_piece = (u_dut.busy_r == open_r) &&
      (!open_r || ((u_dut.cur_host_r == HOST_W'(open_host_r)) &&
                   (u_dut.cur_offset_r == open_count_r) &&
                   (u_dut.cur_last_r == open_head_r.lines - 1'b1) &&
                   (open_count_r < open_head_r.lines) &&
                   (u_dut.cur_write_r == open_head_r.write) &&
                   (u_dut.cur_epoch_r == open_head_r.epoch) &&
                   (u_dut.cur_tag_r == open_head_r.tag) &&
                   (u_dut.cur_slot_r == open_head_r.slot) &&
                   (u_dut.cur_line_r == open_head_r.line_addr) &&
                   (open_head_r == head_r[open_host_r]) &&
                   (32'(remaining) <= 32'(free)) &&
                   (32'(occ_r[open_host_r]) + 32'(remaining) <= 32'(i_qos[open_host_r].quota)))) &&
      (32'(in_use) <= TRK_ENTRIES);

  // the arbiter's quota fit at the model's occupancy is the quota compare, and for a cycle after
  // a reset the tracker is empty
  logic run_r;
  logic lemma_fit;

  always_ff @(posedge i_clk) run_r <= i_rst_n;

  always_comb begin
    lemma_fit = run_r || ((occ_r == '0) && (maint_r == '0) && !open_r);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int l = 1; l <= MAX_LINES; l++) begin
        if (u_dut.fit_r[h][occ_r[h][1:0]][l] != (32'(occ_r[h]) + l <= 32'(i_qos[h].quota))) begin
          lemma_fit = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  f_start_in_reset :
  assume property (@(posedge i_clk) !first_cycle_r || !i_rst_n);
  f_quota_stable :
  assume property (@(posedge i_clk) first_cycle_r || (i_qos == qos_r));
  f_quota_range :
  assume property (@(posedge i_clk) quota_ok == '1);
  f_head_lines :
  assume property (@(posedge i_clk) !i_rst_n || ((i_head_valid & ~head_lines_ok) == '0));
  f_head_held :
  assume property (@(posedge i_clk) !i_rst_n || (head_held == '1));
  f_frees :
  assume property (@(posedge i_clk) !i_rst_n || frees_ok);
  f_zero_host :
  assume property (@(posedge i_clk) !i_zero_active || (32'(i_zero_host) < NUM_HOSTS));

  // no allocation beyond the free entries or a host's quota
  f_tracker_room :
  assert property (@(posedge i_clk) !i_rst_n || !alloc_valid || (free != '0));
  f_quota :
  assert property (@(posedge i_clk) !i_rst_n || !alloc_valid || alloc.maint ||
                   (32'(alloc_occ) < 32'(alloc_quota)));

  // a piece is admitted whole, in order and in consecutive cycles, one host at a time
  f_adm_single :
  assert property (@(posedge i_clk) !i_rst_n || adm_single);
  f_adm_line :
  assert property (@(posedge i_clk) !i_rst_n || adm_ok);
  f_adm_consecutive :
  assert property (@(posedge i_clk) !i_rst_n || piece_kept);
  f_zero_grant :
  assert property (@(posedge i_clk) !i_rst_n || zero_ok);

  // induction lemmas
  f_lemma_piece :
  assert property (@(posedge i_clk) !i_rst_n || lemma_piece);
  f_lemma_fit :
  assert property (@(posedge i_clk) !i_rst_n || lemma_fit);
`else
  m_quota_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $stable(i_qos));
  m_quota_range :
  assume property (@(posedge i_clk) quota_ok == '1);
  m_head_lines :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (i_head_valid & ~head_lines_ok) == '0);
  m_head_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) head_held == '1);
  m_frees :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) frees_ok);

  a_tracker_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_valid |-> free != '0);
  a_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   alloc_valid && !alloc.maint |-> 32'(alloc_occ) < 32'(alloc_quota));
  a_adm_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_single);
  a_adm_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_ok);
  a_adm_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r |-> piece_kept);
  a_zero_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zero_grant |-> zero_ok);
  a_lemma_piece :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_piece);
  a_lemma_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_fit);
`endif

endmodule
