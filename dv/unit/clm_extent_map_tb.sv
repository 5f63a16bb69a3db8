module clm_extent_map_bench
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int FMAP_ENTRIES = 2048,
    parameter int OWN_ENTRIES = 16384,
    parameter int BANK_DEPTH = 2048,
    parameter int unsigned SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int INIT_LIMIT = 2048;
  localparam int BANKS = OWN_ENTRIES / BANK_DEPTH;

  logic                                  rst_n;
  logic        [NUM_HOSTS-1:0]           lk_valid;
  logic        [NUM_HOSTS-1:0][LX_W-1:0] lk_lx;
  logic        [NUM_HOSTS-1:0]           lk_ready;
  fmap_entry_t [NUM_HOSTS-1:0]           lk_entry;
  logic        [NUM_HOSTS-1:0]           lk_epoch;
  logic                                  upd_valid;
  logic                                  upd_write;
  logic                                  upd_flip;
  logic        [   HOST_W-1:0]           upd_host;
  logic        [     LX_W-1:0]           upd_lx;
  fmap_entry_t                           upd_entry;
  fmap_entry_t                           upd_rdata;
  logic                                  own_valid;
  logic                                  own_write;
  logic        [     DX_W-1:0]           own_dx;
  own_entry_t                            own_wdata;
  own_entry_t                            own_rdata;
  logic        [NUM_HOSTS-1:0]           epoch;
  logic                                  init_done;

  clm_extent_map #(
      .NUM_HOSTS   (NUM_HOSTS),
      .FMAP_ENTRIES(FMAP_ENTRIES),
      .OWN_ENTRIES (OWN_ENTRIES)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_lk_valid (lk_valid),
      .i_lk_lx    (lk_lx),
      .o_lk_ready (lk_ready),
      .o_lk_entry (lk_entry),
      .o_lk_epoch (lk_epoch),
      .i_upd_valid(upd_valid),
      .i_upd_write(upd_write),
      .i_upd_flip (upd_flip),
      .i_upd_host (upd_host),
      .i_upd_lx   (upd_lx),
      .i_upd_entry(upd_entry),
      .o_upd_rdata(upd_rdata),
      .i_own_valid(own_valid),
      .i_own_write(own_write),
      .i_own_dx   (own_dx),
      .i_own_wdata(own_wdata),
      .o_own_rdata(own_rdata),
      .o_epoch    (epoch),
      .o_init_done(init_done)
  );

  // reference state
  fmap_entry_t model_fmap       [  NUM_HOSTS] [FMAP_ENTRIES];
  own_entry_t  model_own        [OWN_ENTRIES];
  bit          model_epoch      [  NUM_HOSTS];

  // an update reaches the map the cycle after it is offered
  bit          stage_valid;
  bit          stage_write;
  bit          stage_flip;
  int          stage_host;
  int          stage_lx;
  fmap_entry_t stage_entry;

  // expectations for the next cycle, and for the registered read data the cycle after
  bit          lk_pending       [  NUM_HOSTS];
  fmap_entry_t lk_expected      [  NUM_HOSTS];
  bit          lk_epoch_expected[  NUM_HOSTS];
  bit          upd_pending      [          2];
  fmap_entry_t upd_expected     [          2];
  bit          own_pending      [          2];
  own_entry_t  own_expected     [          2];

  int          init_cycles;
  bit          init_seen;
  int          issued           [  NUM_HOSTS];
  int          checks;

  task automatic fail(string text);
    errors++;
    $error("clm_extent_map_bench(%0d hosts): cycle %0d: %s", NUM_HOSTS, init_cycles, text);
  endtask

  task automatic clear_model();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      model_epoch[h] = 1'b0;
      lk_pending[h]  = 1'b0;
      for (int x = 0; x < FMAP_ENTRIES; x++) model_fmap[h][x] = '0;
    end
    for (int d = 0; d < OWN_ENTRIES; d++)
      model_own[d] = '{state: OWN_FREE, owner: '0, sharers: '0};
    upd_pending = '{default: 1'b0};
    own_pending = '{default: 1'b0};
    stage_valid = 1'b0;
  endtask

  // every check sees the values before the edge
  always @(posedge clk) begin
    bit expected_ready[NUM_HOSTS];
    if (!rst_n) begin
      init_cycles = 0;
      init_seen   = 1'b0;
      clear_model();
    end else begin
      if (!init_done) init_cycles++;
      if (init_seen && !init_done) fail("o_init_done fell");
      if (init_done && !init_seen) begin
        init_seen = 1'b1;
        if (init_cycles > INIT_LIMIT)
          fail($sformatf("initialization took %0d cycles", init_cycles));
      end

      for (int h = 0; h < NUM_HOSTS; h++) begin
        expected_ready[h] = init_done && !(stage_valid && stage_host == h);
        checks++;
        if (lk_ready[h] !== expected_ready[h]) begin
          fail($sformatf("host %0d lk_ready %0d, expected %0d", h, lk_ready[h], expected_ready[h]));
        end
        if (lk_pending[h]) begin
          checks++;
          if (lk_entry[h] !== lk_expected[h] || lk_epoch[h] !== lk_epoch_expected[h]) begin
            fail($sformatf(
                 "host %0d lookup gave %h epoch %0d, expected %h epoch %0d",
                 h,
                 lk_entry[h],
                 lk_epoch[h],
                 lk_expected[h],
                 lk_epoch_expected[h]
                 ));
          end
        end
        if (epoch[h] !== model_epoch[h]) fail($sformatf("host %0d epoch %0d", h, epoch[h]));
      end
      if (upd_pending[1]) begin
        checks++;
        if (upd_rdata !== upd_expected[1]) begin
          fail($sformatf("update read gave %h, expected %h", upd_rdata, upd_expected[1]));
        end
      end
      if (own_pending[1]) begin
        checks++;
        if (own_rdata !== own_expected[1]) begin
          fail($sformatf("ownership read gave %h, expected %h", own_rdata, own_expected[1]));
        end
      end
      upd_pending[1]  = upd_pending[0];
      upd_expected[1] = upd_expected[0];
      own_pending[1]  = own_pending[0];
      own_expected[1] = own_expected[0];

      // this cycle's reads, then its writes
      for (int h = 0; h < NUM_HOSTS; h++) begin
        lk_pending[h] = lk_valid[h] && expected_ready[h];
        if (lk_pending[h]) begin
          issued[h]++;
          lk_expected[h] = model_fmap[h][int'(lk_lx[h])%FMAP_ENTRIES];
          lk_epoch_expected[h] = model_epoch[h];
        end
      end
      upd_pending[0] = stage_valid && !stage_write;
      if (upd_pending[0]) upd_expected[0] = model_fmap[stage_host][stage_lx];
      own_pending[0] = own_valid && !own_write;
      if (own_pending[0]) own_expected[0] = model_own[int'(own_dx)];
      if (stage_valid && stage_write) begin
        model_fmap[stage_host][stage_lx] = stage_entry;
        if (stage_flip) model_epoch[stage_host] = !model_epoch[stage_host];
      end
      if (own_valid && own_write) model_own[int'(own_dx)] = own_wdata;

      stage_valid = upd_valid;
      stage_write = upd_write;
      stage_flip  = upd_flip;
      stage_host  = int'(upd_host);
      stage_lx    = int'(upd_lx);
      stage_entry = upd_entry;
    end
  end

  // driver helpers, all at the falling edge
  function automatic fmap_entry_t random_entry();
    fmap_entry_t entry;
    entry = fmap_entry_t'($urandom);
    entry.dx = DX_W'($urandom_range(OWN_ENTRIES - 1));
    return entry;
  endfunction

  function automatic own_entry_t random_own();
    own_entry_t entry;
    entry.state   = own_state_e'($urandom_range(2));
    entry.owner   = HOST_W'($urandom_range(NUM_HOSTS - 1));
    entry.sharers = MAX_HOSTS'($urandom);
    return entry;
  endfunction

  task automatic quiet();
    lk_valid  = '0;
    upd_valid = 1'b0;
    upd_write = 1'b0;
    upd_flip  = 1'b0;
    own_valid = 1'b0;
    own_write = 1'b0;
  endtask

  task automatic random_lookups(int percent);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      lk_valid[h] = ($urandom_range(99) < percent);
      lk_lx[h] = LX_W'($urandom_range(FMAP_ENTRIES - 1));
      if ($urandom_range(7) == 0) lk_lx[h] = LX_W'($urandom);
    end
  endtask

  task automatic update(bit write, bit flip, int host, int lx, fmap_entry_t entry);
    upd_valid = 1'b1;
    upd_write = write;
    upd_flip = flip;
    upd_host = HOST_W'(host);
    upd_lx = LX_W'(lx);
    upd_entry = entry;
  endtask

  task automatic own_access(bit write, int dx, own_entry_t entry);
    own_valid = 1'b1;
    own_write = write;
    own_dx = DX_W'(dx);
    own_wdata = entry;
  endtask

  task automatic reset_and_init();
    @(negedge clk);
    quiet();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // lookups offered during initialization are never taken
    while (!init_done) begin
      random_lookups(50);
      @(negedge clk);
    end
    quiet();
    if (init_cycles != INIT_LIMIT) fail($sformatf("initialization took %0d cycles", init_cycles));
  endtask

  task automatic readback_all();
    for (int x = 0; x < FMAP_ENTRIES; x++) begin
      quiet();
      lk_valid = '1;
      for (int h = 0; h < NUM_HOSTS; h++) lk_lx[h] = LX_W'(x);
      @(negedge clk);
    end
    quiet();
    for (int d = 0; d < OWN_ENTRIES; d++) begin
      own_access(1'b0, d, '0);
      @(negedge clk);
    end
    quiet();
    @(negedge clk);
  endtask

  // Updates on one host's map every cycle, while every host looks up every cycle. The busy host
  // takes only the lookup of the first cycle, before the first update reaches its map.
  task automatic updates_on_one_host(int busy_host, int cycles);
    for (int h = 0; h < NUM_HOSTS; h++) issued[h] = 0;
    for (int c = 0; c < cycles; c++) begin
      random_lookups(100);
      update(1'($urandom_range(1)), 1'b0, busy_host, $urandom_range(FMAP_ENTRIES - 1),
             random_entry());
      @(negedge clk);
    end
    quiet();
    @(negedge clk);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (issued[h] != ((h == busy_host) ? 1 : cycles)) begin
        fail($sformatf("host %0d issued %0d lookups in %0d cycles", h, issued[h], cycles));
      end
    end
  endtask

  // lookups around a cut-off write, checked against constants
  task automatic flip_timing(int host, int lx);
    fmap_entry_t old_entry;
    fmap_entry_t new_entry;
    bit          old_epoch;
    old_entry = '{valid: 1'b1, rw: 1'b1, owner: 1'b1, dx: DX_W'(OWN_ENTRIES - 1)};
    new_entry = '0;

    update(1'b1, 1'b0, host, lx, old_entry);
    @(negedge clk);
    quiet();
    repeat (2) @(negedge clk);
    old_epoch = epoch[host];

    // the map still takes a lookup in the cycle the cut-off is offered
    update(1'b1, 1'b1, host, lx, new_entry);
    lk_valid[host] = 1'b1;
    lk_lx[host] = LX_W'(lx);
    @(posedge clk);
    if (!lk_ready[host]) fail("lookup in the cycle the cut-off is offered not taken");
    @(negedge clk);
    quiet();
    lk_valid[host] = 1'b1;
    lk_lx[host] = LX_W'(lx);
    @(posedge clk);
    if (lk_ready[host]) fail("lookup taken in the cut-off cycle");
    if (lk_entry[host] !== old_entry || lk_epoch[host] !== old_epoch) begin
      fail("lookup before the cut-off did not see the old entry and epoch");
    end
    @(negedge clk);
    if (epoch[host] !== !old_epoch) fail("epoch did not flip with the cut-off");
    @(posedge clk);
    if (!lk_ready[host]) fail("lookup after the cut-off not taken");
    @(negedge clk);
    quiet();
    @(posedge clk);
    if (lk_entry[host] !== new_entry || lk_epoch[host] !== !old_epoch) begin
      fail("lookup after the cut-off did not see the new entry and epoch");
    end
    @(negedge clk);
  endtask

  task automatic ownership_banks();
    own_entry_t entry;
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < 3; k++) begin
        int dx;
        dx = b * BANK_DEPTH + ((k == 2) ? BANK_DEPTH - 1 : k);
        entry = '{state: OWN_OWNED, owner: HOST_W'(b), sharers: MAX_HOSTS'(dx)};
        own_access(1'b1, dx, entry);
        @(negedge clk);
        own_access(1'b0, dx, '0);
        @(negedge clk);
      end
    end
    quiet();
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < 3; k++) begin
        own_access(1'b0, b * BANK_DEPTH + ((k == 2) ? BANK_DEPTH - 1 : k), '0);
        @(negedge clk);
      end
    end
    quiet();
    @(negedge clk);
  endtask

  task automatic random_traffic(int cycles);
    for (int c = 0; c < cycles; c++) begin
      quiet();
      random_lookups(70);
      if ($urandom_range(1) == 0) begin
        int host;
        host = (($urandom_range(3) == 0) ? $urandom_range(NUM_HOSTS - 1) : 0);
        case ($urandom_range(
            3
        ))
          0: update(1'b0, 1'b0, host, $urandom_range(FMAP_ENTRIES - 1), '0);
          1: update(1'b1, 1'b1, host, $urandom_range(FMAP_ENTRIES - 1), random_entry());
          default: update(1'b1, 1'b0, host, $urandom_range(7), random_entry());
        endcase
      end
      if ($urandom_range(1) == 0) begin
        own_access(1'($urandom_range(1)), $urandom_range(OWN_ENTRIES - 1), random_own());
      end
      @(negedge clk);
    end
    quiet();
    @(negedge clk);
  endtask

  initial begin
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    lk_lx = '0;
    upd_host = '0;
    upd_lx = '0;
    upd_entry = '0;
    own_dx = '0;
    own_wdata = '0;
    for (int h = 0; h < NUM_HOSTS; h++) issued[h] = 0;
    quiet();

    reset_and_init();
    readback_all();
    updates_on_one_host(NUM_HOSTS - 1, 300);
    updates_on_one_host(0, 300);
    for (int h = 0; h < NUM_HOSTS; h++) flip_timing(h, h % FMAP_ENTRIES);
    flip_timing(1, FMAP_ENTRIES - 1);
    ownership_banks();
    random_traffic(20000);

    // reset in the middle of traffic clears the maps again
    fork
      random_traffic(200);
      begin
        repeat (100) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    reset_and_init();
    readback_all();
    random_traffic(2000);
    repeat (2) @(negedge clk);

    if ($test$plusargs("verbose")) begin
      $display("clm_extent_map_bench(%0d hosts): %0d checks", NUM_HOSTS, checks);
    end
    done = 1'b1;
  end

endmodule

module clm_extent_map_tb;
  import clm_pkg::*;

  localparam int CYCLE_LIMIT = 400_000;

  logic   clk;
  longint cycle;
  logic   done_large;
  logic   done_small;
  int     errors_large;
  int     errors_small;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // cycle watchdog
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(CYCLE_LIMIT)) begin
      $fatal(1, "clm_extent_map_tb: watchdog expired at cycle %0d", cycle);
    end
  end

  clm_extent_map_bench #(
      .NUM_HOSTS   (LARGE_HOSTS),
      .FMAP_ENTRIES(LARGE_FMAP_ENTRIES),
      .OWN_ENTRIES (LARGE_OWN_ENTRIES),
      .BANK_DEPTH  (2048),
      .SEED        (32'h0e11_a001)
  ) u_large (
      .clk   (clk),
      .done  (done_large),
      .errors(errors_large)
  );

  clm_extent_map_bench #(
      .NUM_HOSTS   (SMALL_HOSTS),
      .FMAP_ENTRIES(SMALL_FMAP_ENTRIES),
      .OWN_ENTRIES (SMALL_OWN_ENTRIES),
      .BANK_DEPTH  (2048),
      .SEED        (32'h0e11_a002)
  ) u_small (
      .clk   (clk),
      .done  (done_small),
      .errors(errors_small)
  );

  initial begin
    wait (done_large === 1'b1 && done_small === 1'b1);
    if (errors_large != 0 || errors_small != 0) begin
      $fatal(1, "clm_extent_map_tb: %0d errors in the large build, %0d in the small build",
             errors_large, errors_small);
    end
    $display("PASS clm_extent_map_tb");
    $finish;
  end

endmodule
