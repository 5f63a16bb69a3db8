module clm_extent_map
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int FMAP_ENTRIES = 2048,
    parameter int OWN_ENTRIES = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookups, one per host
    input  logic        [NUM_HOSTS-1:0]           i_lk_valid,
    input  logic        [NUM_HOSTS-1:0][LX_W-1:0] i_lk_lx,
    output logic        [NUM_HOSTS-1:0]           o_lk_ready,
    output fmap_entry_t [NUM_HOSTS-1:0]           o_lk_entry,
    output logic        [NUM_HOSTS-1:0]           o_lk_epoch,

    // forward map update port
    input  logic                     i_upd_valid,
    input  logic                     i_upd_write,
    input  logic                     i_upd_flip,
    input  logic        [HOST_W-1:0] i_upd_host,
    input  logic        [  LX_W-1:0] i_upd_lx,
    input  fmap_entry_t              i_upd_entry,
    output fmap_entry_t              o_upd_rdata,

    // ownership table port
    input  logic                  i_own_valid,
    input  logic                  i_own_write,
    input  logic       [DX_W-1:0] i_own_dx,
    input  own_entry_t            i_own_wdata,
    output own_entry_t            o_own_rdata,

    output logic [NUM_HOSTS-1:0] o_epoch,
    output logic                 o_init_done
);

  localparam int FMAP_ADDR_W = $clog2(FMAP_ENTRIES);
  localparam int BANK_MAX = 2048;
  localparam int BANK_DEPTH = (OWN_ENTRIES < BANK_MAX) ? OWN_ENTRIES : BANK_MAX;
  localparam int BANKS = OWN_ENTRIES / BANK_DEPTH;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int INIT_DEPTH = (FMAP_ENTRIES > BANK_DEPTH) ? FMAP_ENTRIES : BANK_DEPTH;
  localparam int INIT_W = $clog2(INIT_DEPTH);
  localparam own_entry_t OWN_ENTRY_FREE = '{state: OWN_FREE, owner: '0, sharers: '0};

  // initialization sweep, one entry of every ram per cycle
  logic              init_done_r;
  logic [INIT_W-1:0] init_index_r;
  logic              init_active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      init_index_r <= '0;
    end else if (!init_done_r) begin
      init_index_r <= init_index_r + 1'b1;
      if (init_index_r == INIT_W'(INIT_DEPTH - 1)) init_done_r <= 1'b1;
    end
  end

  assign init_active = !init_done_r;
  assign o_init_done = init_done_r;

  // Updates are registered where they enter and reach the map a cycle later, so that the
  // lookup ready of the host they touch comes straight from a register of its own.
  logic        [  NUM_HOSTS-1:0] upd_req_r;
  logic        [  NUM_HOSTS-1:0] upd_req_nxt;
  logic        [  NUM_HOSTS-1:0] lk_ready_r;
  logic                          init_done_nxt;
  logic                          upd_write_r;
  logic                          upd_flip_r;
  logic        [FMAP_ADDR_W-1:0] upd_lx_r;
  fmap_entry_t                   upd_entry_r;

  assign init_done_nxt = init_done_r || (init_index_r == INIT_W'(INIT_DEPTH - 1));

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      upd_req_nxt[h] = init_done_r && i_upd_valid && (i_upd_host == HOST_W'(h));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_req_r  <= '0;
      lk_ready_r <= '0;
    end else begin
      upd_req_r  <= upd_req_nxt;
      lk_ready_r <= init_done_nxt ? ~upd_req_nxt : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_upd_valid) begin
      upd_write_r <= i_upd_write;
      upd_flip_r  <= i_upd_flip;
      upd_lx_r    <= FMAP_ADDR_W'(i_upd_lx);
      upd_entry_r <= i_upd_entry;
    end
  end

  // forward maps
  logic        [NUM_HOSTS-1:0] upd_hit_r;
  logic        [NUM_HOSTS-1:0] lk_issue;
  fmap_entry_t                 fmap_rdata[NUM_HOSTS];
  logic                        fmap_init;

  assign fmap_init = init_active && (32'(init_index_r) < FMAP_ENTRIES);

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_fmap
    logic                          ram_en;
    logic                          ram_wr;
    logic        [FMAP_ADDR_W-1:0] ram_addr;
    fmap_entry_t                   ram_wdata;

    assign o_lk_ready[h] = lk_ready_r[h];
    assign lk_issue[h]   = i_lk_valid[h] && o_lk_ready[h];

    always_comb begin
      ram_en = fmap_init || upd_req_r[h] || lk_issue[h];
      ram_wr = init_active || (upd_req_r[h] && upd_write_r);
      ram_wdata = init_active ? fmap_entry_t'('0) : upd_entry_r;
      if (init_active) ram_addr = FMAP_ADDR_W'(init_index_r);
      else if (upd_req_r[h]) ram_addr = upd_lx_r;
      else ram_addr = FMAP_ADDR_W'(i_lk_lx[h]);
    end

    clm_ram_1p #(
        .WIDTH(FMAP_ENTRY_W),
        .DEPTH(FMAP_ENTRIES)
    ) u_fmap (
        .i_clk    (i_clk),
        .i_en     (ram_en),
        .i_wr     (ram_wr),
        .i_addr   (ram_addr),
        .i_wr_data(ram_wdata),
        .o_rd_data(fmap_rdata[h])
    );

    assign o_lk_entry[h] = fmap_rdata[h];
  end

  // epochs flip with the cut-off write
  logic [NUM_HOSTS-1:0] epoch_r;
  logic [NUM_HOSTS-1:0] lk_epoch_r;
  logic [NUM_HOSTS-1:0] epoch_flip;

  assign epoch_flip = (upd_write_r && upd_flip_r) ? upd_req_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r    <= '0;
      lk_epoch_r <= '0;
      upd_hit_r  <= '0;
    end else begin
      epoch_r    <= epoch_r ^ epoch_flip;
      lk_epoch_r <= epoch_r;
      upd_hit_r  <= upd_req_r;
    end
  end

  assign o_lk_epoch = lk_epoch_r;
  assign o_epoch = epoch_r;

  // update read data, registered because the macros are spread across the unit
  fmap_entry_t upd_rdata_nxt;
  fmap_entry_t upd_rdata_r;

  always_comb begin
    upd_rdata_nxt = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      upd_rdata_nxt = upd_rdata_nxt | (fmap_rdata[h] & {FMAP_ENTRY_W{upd_hit_r[h]}});
    end
  end

  always_ff @(posedge i_clk) begin
    upd_rdata_r <= upd_rdata_nxt;
  end

  assign o_upd_rdata = upd_rdata_r;

  // ownership table banks
  logic       [BANKS-1:0] own_hit;
  logic       [BANKS-1:0] own_hit_r;
  own_entry_t             own_rdata [BANKS];
  logic                   own_init;

  assign own_init = init_active && (32'(init_index_r) < BANK_DEPTH);

  for (genvar b = 0; b < BANKS; b++) begin : g_own
    logic                         ram_en;
    logic                         ram_wr;
    logic       [BANK_ADDR_W-1:0] ram_addr;
    own_entry_t                   ram_wdata;

    if (BANKS > 1) begin : g_select
      assign own_hit[b] = init_done_r && i_own_valid &&
          (i_own_dx[DX_W-1:BANK_ADDR_W] == (DX_W - BANK_ADDR_W)'(b));
    end else begin : g_single
      assign own_hit[b] = init_done_r && i_own_valid;
    end

    always_comb begin
      ram_en = own_init || own_hit[b];
      ram_wr = init_active || i_own_write;
      ram_wdata = init_active ? OWN_ENTRY_FREE : i_own_wdata;
      ram_addr = init_active ? BANK_ADDR_W'(init_index_r) : i_own_dx[BANK_ADDR_W-1:0];
    end

    clm_ram_1p #(
        .WIDTH(OWN_ENTRY_W),
        .DEPTH(BANK_DEPTH)
    ) u_own (
        .i_clk    (i_clk),
        .i_en     (ram_en),
        .i_wr     (ram_wr),
        .i_addr   (ram_addr),
        .i_wr_data(ram_wdata),
        .o_rd_data(own_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_hit_r <= '0;
    end else begin
      own_hit_r <= own_hit;
    end
  end

  // ownership read data, registered like the update read data
  own_entry_t own_rdata_nxt;
  own_entry_t own_rdata_r;

  always_comb begin
    own_rdata_nxt = '0;
    for (int b = 0; b < BANKS; b++) begin
      own_rdata_nxt = own_rdata_nxt | (own_rdata[b] & {OWN_ENTRY_W{own_hit_r[b]}});
    end
  end

  always_ff @(posedge i_clk) begin
    own_rdata_r <= own_rdata_nxt;
  end

  assign o_own_rdata = own_rdata_r;

  if (FMAP_ENTRIES != (1 << FMAP_ADDR_W) || FMAP_ENTRIES > (1 << LX_W) ||
      OWN_ENTRIES != BANKS * BANK_DEPTH || OWN_ENTRIES > (1 << DX_W) ||
      NUM_HOSTS > (1 << HOST_W)) begin : g_bad_build
    $error("clm_extent_map: build parameters out of range");
  end

`ifndef SYNTHESIS
  a_upd_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> o_init_done)
  else $error("clm_extent_map: forward map update before initialization");

  a_own_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_own_valid |-> o_init_done)
  else $error("clm_extent_map: ownership access before initialization");

  a_upd_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> ((32'(i_upd_host) < NUM_HOSTS) && (32'(i_upd_lx) < FMAP_ENTRIES)))
  else $error("clm_extent_map: update outside the forward maps");

  a_own_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_own_valid |-> (32'(i_own_dx) < OWN_ENTRIES))
  else $error("clm_extent_map: ownership index out of range");

  a_flip_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_upd_valid && i_upd_flip) |-> i_upd_write)
  else $error("clm_extent_map: epoch flip without a write");

  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      upd_req_r
  ) && $onehot0(
      own_hit
  ));

  logic [NUM_HOSTS-1:0] epoch_seen_r;
  logic                 flip_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_seen_r <= '0;
      flip_seen_r  <= 1'b0;
    end else begin
      epoch_seen_r <= epoch_r;
      flip_seen_r  <= (upd_req_r != '0) && upd_write_r && upd_flip_r;
    end
  end

  a_epoch_flips_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(epoch_r ^ epoch_seen_r));

  a_epoch_needs_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (epoch_r != epoch_seen_r) |-> flip_seen_r)
  else $error("clm_extent_map: epoch changed without a flip write");

  a_init_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |=> o_init_done);

  a_ready_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   lk_ready_r == (init_done_r ? ~upd_req_r : '0));

  a_no_lookup_of_updated_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lk_issue & upd_req_r) == '0);
`endif

endmodule
