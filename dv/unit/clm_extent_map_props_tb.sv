module clm_extent_map_props_tb;
  import clm_pkg::*;

  localparam int NUM_HOSTS = 4;
  localparam int FMAP_ENTRIES = 16;
  localparam int OWN_ENTRIES = 16;
  localparam int CYCLES = 60000;
  localparam int RESET_EVERY = 20000;
  localparam int WATCHDOG_CYCLES = 120000;

  logic                                  i_clk;
  logic                                  i_rst_n;
  logic        [NUM_HOSTS-1:0]           lk_valid;
  logic        [NUM_HOSTS-1:0][LX_W-1:0] lk_lx;
  logic                                  upd_valid;
  logic                                  upd_write;
  logic                                  upd_flip;
  logic        [   HOST_W-1:0]           upd_host;
  logic        [     LX_W-1:0]           upd_lx;
  fmap_entry_t                           upd_entry;
  logic                                  own_valid;
  logic                                  own_write;
  logic        [     DX_W-1:0]           own_dx;
  own_entry_t                            own_wdata;
  logic        [          1:0]           watch_host;
  logic        [     LX_W-1:0]           watch_lx;
  logic        [     DX_W-1:0]           watch_dx;

  clm_extent_map_props #(
      .NUM_HOSTS   (NUM_HOSTS),
      .FMAP_ENTRIES(FMAP_ENTRIES),
      .OWN_ENTRIES (OWN_ENTRIES)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lk_valid  (lk_valid),
      .i_lk_lx     (lk_lx),
      .i_upd_valid (upd_valid),
      .i_upd_write (upd_write),
      .i_upd_flip  (upd_flip),
      .i_upd_host  (upd_host),
      .i_upd_lx    (upd_lx),
      .i_upd_entry (upd_entry),
      .i_own_valid (own_valid),
      .i_own_write (own_write),
      .i_own_dx    (own_dx),
      .i_own_wdata (own_wdata),
      .i_watch_host(watch_host),
      .i_watch_lx  (watch_lx),
      .i_watch_dx  (watch_dx)
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int cycle;
  int watched_lookups;
  int flips;

  // lookups everywhere, updates and ownership accesses aimed at the watched entries half the time
  task automatic drive();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      lk_valid[h] = ($urandom_range(99) < 70);
      lk_lx[h] = ($urandom_range(3) == 0) ? watch_lx : LX_W'($urandom_range(FMAP_ENTRIES + 3));
    end
    upd_valid = u_props.init_done && ($urandom_range(99) < 30);
    upd_write = 1'($urandom);
    upd_flip = upd_write && ($urandom_range(3) == 0);
    upd_host = ($urandom_range(1) == 0) ? HOST_W'(watch_host) :
        HOST_W'($urandom_range(NUM_HOSTS - 1));
    upd_lx = ($urandom_range(1) == 0) ? watch_lx : LX_W'($urandom_range(FMAP_ENTRIES - 1));
    upd_entry = fmap_entry_t'($urandom);
    own_valid = u_props.init_done && ($urandom_range(99) < 30);
    own_write = 1'($urandom);
    own_dx = ($urandom_range(1) == 0) ? watch_dx : DX_W'($urandom_range(OWN_ENTRIES - 1));
    own_wdata = own_entry_t'({$urandom, $urandom});
    if (u_props.lk_watch_r) watched_lookups++;
    if (upd_valid && upd_flip) flips++;
  endtask

  task automatic pick_watch();
    watch_host = 2'($urandom);
    watch_lx   = LX_W'($urandom_range(FMAP_ENTRIES - 1));
    watch_dx   = DX_W'($urandom_range(OWN_ENTRIES - 1));
  endtask

  initial begin
    watched_lookups = 0;
    flips = 0;
    lk_valid = '0;
    lk_lx = '0;
    upd_valid = 1'b0;
    own_valid = 1'b0;
    pick_watch();
    drive();
    upd_valid = 1'b0;
    own_valid = 1'b0;
    i_rst_n   = 1'b0;
    repeat (3) @(posedge i_clk);
    #1 i_rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // reset in mid-traffic, initialization starting over
      if ((cycle % RESET_EVERY) == RESET_EVERY - 1) begin
        i_rst_n   = 1'b0;
        upd_valid = 1'b0;
        own_valid = 1'b0;
        pick_watch();
        @(posedge i_clk);
        #1 i_rst_n = 1'b1;
      end
      drive();
      @(posedge i_clk);
      #1;
    end

    if (watched_lookups < 1000 || flips < 100)
      $fatal(
          1,
          "FAIL clm_extent_map_props_tb: stimulus too weak (%0d lookups, %0d flips)",
          watched_lookups,
          flips
      );
    $display("clm_extent_map_props_tb: %0d lookups of the watched entry, %0d epoch flips",
             watched_lookups, flips);
    $display("PASS clm_extent_map_props_tb");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "FAIL clm_extent_map_props_tb: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
