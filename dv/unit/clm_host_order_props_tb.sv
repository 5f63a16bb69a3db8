module clm_host_order_props_tb;
  import clm_pkg::*;

  localparam int CYCLES = 60000;
  localparam int RESET_EVERY = 15000;
  localparam int WATCHDOG_CYCLES = 120000;
  localparam int TAGS_IN_USE = 16;

  logic                     i_clk;
  logic                     i_rst_n;

  // one bench with all tags and the lemma off, one on the first tags with the lemma on
  logic [1:0]               alloc_valid;
  logic [1:0][   TAG_W-1:0] alloc_tag;
  logic [1:0][AXI_ID_W-1:0] alloc_id;
  logic [1:0]               release_valid;
  logic [1:0][   TAG_W-1:0] release_tag;
  logic [1:0][   TAG_W-1:0] watch_tag;
  logic [1:0][AXI_ID_W-1:0] watch_id;

  clm_host_order_props u_all (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc_valid  (alloc_valid[0]),
      .i_alloc_tag    (alloc_tag[0]),
      .i_alloc_id     (alloc_id[0]),
      .i_release_valid(release_valid[0]),
      .i_release_tag  (release_tag[0]),
      .i_watch_tag    (watch_tag[0]),
      .i_watch_id     (watch_id[0])
  );

  clm_host_order_props #(
      .TAGS_IN_USE(TAGS_IN_USE)
  ) u_window (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc_valid  (alloc_valid[1]),
      .i_alloc_tag    (alloc_tag[1]),
      .i_alloc_id     (alloc_id[1]),
      .i_release_valid(release_valid[1]),
      .i_release_tag  (release_tag[1]),
      .i_watch_tag    (watch_tag[1]),
      .i_watch_id     (watch_id[1])
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  int cycle;
  int watched_heads;
  int watched_waits;

  // allocate a free tag and release a head, from the bench's own view of the tags
  task automatic drive_one(input int bench, input int tag_limit, input logic [TAGS-1:0] active,
                           input logic [TAGS-1:0] head, input int id_span);
    int free_tags[$];
    int heads[$];
    for (int t = 0; t < tag_limit; t++) begin
      if (!active[t]) free_tags.push_back(t);
      else if (head[t]) heads.push_back(t);
    end
    alloc_valid[bench]   = 1'b0;
    release_valid[bench] = 1'b0;
    alloc_tag[bench]     = TAG_W'($urandom_range(tag_limit - 1));
    alloc_id[bench]      = AXI_ID_W'($urandom);
    release_tag[bench]   = TAG_W'($urandom);
    if ((heads.size() != 0) && ($urandom_range(99) < 45)) begin
      release_valid[bench] = 1'b1;
      release_tag[bench]   = TAG_W'(heads[$urandom_range(heads.size()-1)]);
    end
    if ((free_tags.size() != 0) && ($urandom_range(99) < 55)) begin
      alloc_valid[bench] = 1'b1;
      alloc_tag[bench] = TAG_W'(free_tags[$urandom_range(free_tags.size()-1)]);
      alloc_id[bench] = ($urandom_range(2) == 0) ? watch_id[bench] :
          AXI_ID_W'($urandom_range(id_span - 1));
      if (alloc_tag[bench] == watch_tag[bench]) alloc_id[bench] = watch_id[bench];
    end
  endtask

  task automatic drive();
    drive_one(0, TAGS, u_all.active, u_all.head, 4);
    drive_one(1, TAGS_IN_USE, u_window.active, u_window.head, 3);
    if (u_all.watch_active && u_all.head[watch_tag[0]]) watched_heads++;
    if (u_all.watch_active && !u_all.head[watch_tag[0]]) watched_waits++;
  endtask

  task automatic pick_watch();
    watch_tag[0] = TAG_W'($urandom);
    watch_id[0]  = AXI_ID_W'($urandom_range(3));
    watch_tag[1] = TAG_W'($urandom_range(TAGS_IN_USE - 1));
    watch_id[1]  = AXI_ID_W'($urandom_range(2));
  endtask

  initial begin
    watched_heads = 0;
    watched_waits = 0;
    alloc_valid = '0;
    release_valid = '0;
    alloc_tag = '0;
    alloc_id = '0;
    release_tag = '0;
    pick_watch();
    i_rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    #1 i_rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // reset in mid-traffic with new watched tags
      if ((cycle % RESET_EVERY) == RESET_EVERY - 1) begin
        i_rst_n = 1'b0;
        alloc_valid = '0;
        release_valid = '0;
        pick_watch();
        @(posedge i_clk);
        #1 i_rst_n = 1'b1;
      end
      drive();
      @(posedge i_clk);
      #1;
    end

    if (watched_heads < 100 || watched_waits < 100)
      $fatal(
          1,
          "FAIL clm_host_order_props_tb: stimulus too weak (%0d head, %0d waiting)",
          watched_heads,
          watched_waits
      );
    $display("clm_host_order_props_tb: watched tag at the head %0d cycles, behind older tags %0d",
             watched_heads, watched_waits);
    $display("PASS clm_host_order_props_tb");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "FAIL clm_host_order_props_tb: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
