module clm_extent_map_props
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 2,
    parameter int FMAP_ENTRIES = 4,
    parameter int OWN_ENTRIES = 4,
    localparam int HOST_IDX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1,
    localparam int FMAP_ADDR_W = $clog2(FMAP_ENTRIES),
    localparam int BANK_MAX = 2048,
    localparam int BANK_DEPTH = (OWN_ENTRIES < BANK_MAX) ? OWN_ENTRIES : BANK_MAX,
    localparam int BANKS = OWN_ENTRIES / BANK_DEPTH,
    localparam int BANK_ADDR_W = $clog2(BANK_DEPTH),
    localparam int INIT_DEPTH = (FMAP_ENTRIES > BANK_DEPTH) ? FMAP_ENTRIES : BANK_DEPTH,
    localparam int INIT_CNT_W = $clog2(INIT_DEPTH + 2)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_HOSTS-1:0]           i_lk_valid,
    input logic [NUM_HOSTS-1:0][LX_W-1:0] i_lk_lx,

    input logic                     i_upd_valid,
    input logic                     i_upd_write,
    input logic                     i_upd_flip,
    input logic        [HOST_W-1:0] i_upd_host,
    input logic        [  LX_W-1:0] i_upd_lx,
    input fmap_entry_t              i_upd_entry,

    input logic                  i_own_valid,
    input logic                  i_own_write,
    input logic       [DX_W-1:0] i_own_dx,
    input own_entry_t            i_own_wdata,

    // watched host, forward map entry and ownership entry, changed only in reset
    input logic [HOST_IDX_W-1:0] i_watch_host,
    input logic [      LX_W-1:0] i_watch_lx,
    input logic [      DX_W-1:0] i_watch_dx
);

  logic        [NUM_HOSTS-1:0] lk_ready;
  fmap_entry_t [NUM_HOSTS-1:0] lk_entry;
  logic        [NUM_HOSTS-1:0] lk_epoch;
  fmap_entry_t                 upd_rdata;
  own_entry_t                  own_rdata;
  logic        [NUM_HOSTS-1:0] epoch;
  logic                        init_done;

  clm_extent_map #(
      .NUM_HOSTS   (NUM_HOSTS),
      .FMAP_ENTRIES(FMAP_ENTRIES),
      .OWN_ENTRIES (OWN_ENTRIES)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_lk_valid (i_lk_valid),
      .i_lk_lx    (i_lk_lx),
      .o_lk_ready (lk_ready),
      .o_lk_entry (lk_entry),
      .o_lk_epoch (lk_epoch),
      .i_upd_valid(i_upd_valid),
      .i_upd_write(i_upd_write),
      .i_upd_flip (i_upd_flip),
      .i_upd_host (i_upd_host),
      .i_upd_lx   (i_upd_lx),
      .i_upd_entry(i_upd_entry),
      .o_upd_rdata(upd_rdata),
      .i_own_valid(i_own_valid),
      .i_own_write(i_own_write),
      .i_own_dx   (i_own_dx),
      .i_own_wdata(i_own_wdata),
      .o_own_rdata(own_rdata),
      .o_epoch    (epoch),
      .o_init_done(init_done)
  );

  // an update reaches the map the cycle after it is offered
  logic                     upd_valid_r;
  logic                     upd_write_r;
  logic                     upd_flip_r;
  logic        [HOST_W-1:0] upd_host_r;
  logic        [  LX_W-1:0] upd_lx_r;
  fmap_entry_t              upd_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
    end else begin
      upd_valid_r <= i_upd_valid;
    end
    upd_write_r <= i_upd_write;
    upd_flip_r  <= i_upd_flip;
    upd_host_r  <= i_upd_host;
    upd_lx_r    <= i_upd_lx;
    upd_entry_r <= i_upd_entry;
  end

  // reference model: every epoch, the watched forward map entry and the watched ownership entry
  logic        [NUM_HOSTS-1:0] model_epoch_r;
  logic        [NUM_HOSTS-1:0] model_flip;
  fmap_entry_t                 model_entry_r;
  own_entry_t                  model_own_r;
  logic                        upd_watch;
  logic                        own_watch;

  assign upd_watch = upd_valid_r && (upd_host_r == HOST_W'(i_watch_host)) && (upd_lx_r == i_watch_lx);
  assign own_watch = i_own_valid && (i_own_dx == i_watch_dx);

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      model_flip[h] = upd_valid_r && upd_write_r && upd_flip_r && (upd_host_r == HOST_W'(h));
    end
  end

  // initialization leaves every entry zero, which is invalid and free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_epoch_r <= '0;
      model_entry_r <= '0;
      model_own_r   <= '0;
    end else begin
      model_epoch_r <= model_epoch_r ^ model_flip;
      if (upd_watch && upd_write_r) model_entry_r <= upd_entry_r;
      if (own_watch && i_own_write) model_own_r <= i_own_wdata;
    end
  end

  // expected results of the lookups issued last cycle and the reads issued two cycles ago
  logic        [NUM_HOSTS-1:0] lk_issue;
  logic        [NUM_HOSTS-1:0] lk_issue_r;
  logic        [NUM_HOSTS-1:0] lk_epoch_expect_r;
  logic                        lk_watch_r;
  fmap_entry_t                 lk_entry_expect_r;
  logic                        upd_read_watch_r;
  logic                        own_read_watch_r;
  logic                        upd_read_watch_rr;
  logic                        own_read_watch_rr;
  fmap_entry_t                 upd_read_expect_r;
  own_entry_t                  own_read_expect_r;

  assign lk_issue = i_lk_valid & lk_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_issue_r        <= '0;
      lk_watch_r        <= 1'b0;
      upd_read_watch_r  <= 1'b0;
      own_read_watch_r  <= 1'b0;
      upd_read_watch_rr <= 1'b0;
      own_read_watch_rr <= 1'b0;
    end else begin
      lk_issue_r        <= lk_issue;
      lk_watch_r        <= lk_issue[i_watch_host] && (i_lk_lx[i_watch_host] == i_watch_lx);
      upd_read_watch_r  <= upd_watch && !upd_write_r;
      own_read_watch_r  <= own_watch && !i_own_write;
      upd_read_watch_rr <= upd_read_watch_r;
      own_read_watch_rr <= own_read_watch_r;
    end
  end

  // a read writes nothing on its own port, so the model a cycle later still holds the word read
  always_ff @(posedge i_clk) begin
    lk_epoch_expect_r <= model_epoch_r;
    lk_entry_expect_r <= model_entry_r;
    upd_read_expect_r <= model_entry_r;
    own_read_expect_r <= model_own_r;
  end

  // ready for every host but the one the update port takes
  logic [NUM_HOSTS-1:0] ready_expect;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      ready_expect[h] = init_done && !(upd_valid_r && (upd_host_r == HOST_W'(h)));
    end
  end

  logic epoch_lookup_ok;

  assign epoch_lookup_ok = ((lk_issue_r & (lk_epoch ^ lk_epoch_expect_r)) == '0);

  // cycles since reset, saturating
  logic [INIT_CNT_W-1:0] since_reset_r;
  logic                  init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
      init_done_r   <= 1'b0;
    end else begin
      if (since_reset_r <= INIT_CNT_W'(INIT_DEPTH)) since_reset_r <= since_reset_r + 1'b1;
      init_done_r <= init_done;
    end
  end

  // storage seen from outside, for the induction lemmas
  fmap_entry_t [NUM_HOSTS-1:0] fmap_word;
  fmap_entry_t                 watch_fmap_word;
  own_entry_t  [    BANKS-1:0] own_word;
  own_entry_t                  watch_own_word;
  logic                        fmap_written;
  logic                        own_written;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_fmap_word
    assign fmap_word[h] = u_dut.g_fmap[h].u_fmap.mem_r[FMAP_ADDR_W'(i_watch_lx)];
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_own_word
    assign own_word[b] = u_dut.g_own[b].u_own.mem_r[BANK_ADDR_W'(i_watch_dx)];
  end

  assign watch_fmap_word = fmap_word[i_watch_host];
  assign watch_own_word = (BANKS > 1) ? own_word[i_watch_dx>>BANK_ADDR_W] : own_word[0];
  assign fmap_written = u_dut.init_done_r || (32'(u_dut.init_index_r) > 32'(i_watch_lx));
  assign own_written = u_dut.init_done_r ||
      (32'(u_dut.init_index_r) > 32'(i_watch_dx[BANK_ADDR_W-1:0]));

  logic lemma_init;
  logic lemma_store;
  logic lemma_stage;

  assign lemma_init = (u_dut.init_done_r == (since_reset_r >= INIT_CNT_W'(INIT_DEPTH))) &&
      (u_dut.init_done_r || ((32'(u_dut.init_index_r) == 32'(since_reset_r)) &&
                             (model_entry_r == '0) && (model_own_r == '0) && (model_epoch_r == '0)));
  assign lemma_store = (!fmap_written || (watch_fmap_word == model_entry_r)) &&
      (!own_written || (watch_own_word == model_own_r));

  // the unit's update register holds the update offered last cycle
  always_comb begin
    lemma_stage = 1'b1;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (u_dut.upd_req_r[h] != (upd_valid_r && (upd_host_r == HOST_W'(h)))) lemma_stage = 1'b0;
    end
    if (upd_valid_r && ((u_dut.upd_write_r != upd_write_r) || (u_dut.upd_flip_r != upd_flip_r) ||
                        (u_dut.upd_lx_r != FMAP_ADDR_W'(upd_lx_r)) ||
                        (u_dut.upd_entry_r != upd_entry_r)))
      lemma_stage = 1'b0;
  end

  // inputs as last seen
  logic [HOST_IDX_W-1:0] watch_host_r;
  logic [      LX_W-1:0] watch_lx_r;
  logic [      DX_W-1:0] watch_dx_r;
  logic                  live_r;

  always_ff @(posedge i_clk) begin
    watch_host_r <= i_watch_host;
    watch_lx_r   <= i_watch_lx;
    watch_dx_r   <= i_watch_dx;
    live_r       <= i_rst_n;
  end

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  f_start_in_reset :
  assume property (@(posedge i_clk) !first_cycle_r || !i_rst_n);
  f_watch_stable :
  assume property (@(posedge i_clk) first_cycle_r || !i_rst_n ||
                   ((i_watch_host == watch_host_r) && (i_watch_lx == watch_lx_r) &&
                    (i_watch_dx == watch_dx_r)));
  f_watch_range :
  assume property (@(posedge i_clk) (32'(i_watch_host) < NUM_HOSTS) &&
                   (32'(i_watch_lx) < FMAP_ENTRIES) && (32'(i_watch_dx) < OWN_ENTRIES));
  f_update_after_init :
  assume property (@(posedge i_clk) !i_rst_n || !(i_upd_valid || i_own_valid) || init_done);
  f_update_range :
  assume property (@(posedge i_clk) !i_rst_n || !i_upd_valid ||
                   ((32'(i_upd_host) < NUM_HOSTS) && (32'(i_upd_lx) < FMAP_ENTRIES) &&
                    (!i_upd_flip || i_upd_write)));
  f_own_range :
  assume property (@(posedge i_clk) !i_rst_n || !i_own_valid || (32'(i_own_dx) < OWN_ENTRIES));

  // epochs and lookups
  f_epoch :
  assert property (@(posedge i_clk) !i_rst_n || (epoch == model_epoch_r));
  f_lookup_epoch :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || epoch_lookup_ok);
  f_lookup_entry :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || !lk_watch_r ||
                   (lk_entry[watch_host_r] == lk_entry_expect_r));
  f_lookup_ready :
  assert property (@(posedge i_clk) !i_rst_n || (lk_ready == ready_expect));

  // update and ownership reads
  f_update_read :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || !upd_read_watch_rr ||
                   (upd_rdata == upd_read_expect_r));
  f_own_read :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || !own_read_watch_rr ||
                   (own_rdata == own_read_expect_r));

  // initialization completes in its bound and stays complete
  f_init_bound :
  assert property (@(posedge i_clk) !i_rst_n || (since_reset_r < INIT_CNT_W'(INIT_DEPTH)) ||
                   init_done);
  f_init_stays :
  assert property (@(posedge i_clk) !i_rst_n || !init_done_r || init_done);

  // induction lemmas
  f_lemma_init :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || lemma_init);
  f_lemma_store :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || lemma_store);
  f_lemma_stage :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || lemma_stage);
`else
  m_watch_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> $stable(
      i_watch_host
  ) && $stable(
      i_watch_lx
  ) && $stable(
      i_watch_dx
  ));
  m_update_after_init :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid || i_own_valid |-> init_done);
  m_update_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_upd_valid |-> (32'(i_upd_host) < NUM_HOSTS) &&
                   (32'(i_upd_lx) < FMAP_ENTRIES) && (!i_upd_flip || i_upd_write));
  m_own_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_own_valid |-> 32'(i_own_dx) < OWN_ENTRIES);

  a_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) epoch == model_epoch_r);
  a_lookup_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> epoch_lookup_ok);
  a_lookup_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && lk_watch_r |-> lk_entry[watch_host_r] == lk_entry_expect_r);
  a_lookup_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lk_ready == ready_expect);
  a_update_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && upd_read_watch_rr |-> upd_rdata == upd_read_expect_r);
  a_own_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && own_read_watch_rr |-> own_rdata == own_read_expect_r);
  a_init_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   since_reset_r >= INIT_CNT_W'(INIT_DEPTH) |-> init_done);
  a_init_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |=> init_done);
  a_lemma_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> lemma_init);
  a_lemma_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> lemma_store);
  a_lemma_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> lemma_stage);
`endif

endmodule
