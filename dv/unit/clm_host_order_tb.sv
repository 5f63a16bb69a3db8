module clm_host_order_tb;
  import clm_pkg::*;

  localparam int CYCLES = 200000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RESET_AT = 120000;
  localparam int DEFAULT_SEED = 1;

  logic                              i_clk;
  logic                              i_rst_n;
  logic                              i_alloc_valid;
  logic [   TAG_W-1:0]               i_alloc_tag;
  logic [AXI_ID_W-1:0]               i_alloc_id;
  logic                              i_release_valid;
  logic [   TAG_W-1:0]               i_release_tag;
  logic [    TAGS-1:0]               o_active;
  logic [    TAGS-1:0]               o_head;
  logic [    TAGS-1:0][AXI_ID_W-1:0] o_id;

  clm_host_order u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc_valid  (i_alloc_valid),
      .i_alloc_tag    (i_alloc_tag),
      .i_alloc_id     (i_alloc_id),
      .i_release_valid(i_release_valid),
      .i_release_tag  (i_release_tag),
      .o_active       (o_active),
      .o_head         (o_head),
      .o_id           (o_id)
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  // reference model: one queue of tags per id, in arrival order
  bit                  model_active       [TAGS];
  logic [AXI_ID_W-1:0] model_id           [TAGS];
  int                  model_queue        [int]  [$];

  int                  errors;
  int                  cycle;
  int                  checks;
  int                  same_cycle_tail;
  int                  same_cycle_promote;
  int                  long_chains;
  int                  full_cycles;

  // stimulus knobs of the running phase
  int                  alloc_pct;
  int                  release_pct;
  int                  id_span;

  function automatic void model_reset();
    for (int t = 0; t < TAGS; t++) model_active[t] = 0;
    model_queue.delete();
  endfunction

  function automatic bit model_head(int tag);
    int key;
    if (!model_active[tag]) return 0;
    key = int'(model_id[tag]);
    return model_queue[key][0] == tag;
  endfunction

  // compare every output with the model
  task automatic check_outputs();
    for (int t = 0; t < TAGS; t++) begin
      if (o_active[t] !== model_active[t]) begin
        $error("cycle %0d: tag %0d active %b, model %b", cycle, t, o_active[t], model_active[t]);
        errors++;
      end
      if (o_head[t] !== model_head(t)) begin
        $error("cycle %0d: tag %0d head %b, model %b", cycle, t, o_head[t], model_head(t));
        errors++;
      end
      if (model_active[t] && (o_id[t] !== model_id[t])) begin
        $error("cycle %0d: tag %0d id %0h, model %0h", cycle, t, o_id[t], model_id[t]);
        errors++;
      end
      checks++;
    end
  endtask

  // choose this cycle's allocation and release from the model
  task automatic drive();
    int free_tags[$];
    int heads[$];
    int pick;
    int key;

    for (int t = 0; t < TAGS; t++) begin
      if (!model_active[t]) free_tags.push_back(t);
      else if (model_head(t)) heads.push_back(t);
    end
    if (free_tags.size() == 0) full_cycles++;

    i_alloc_valid   = 1'b0;
    i_release_valid = 1'b0;
    i_alloc_tag     = TAG_W'($urandom);
    i_alloc_id      = AXI_ID_W'($urandom);
    i_release_tag   = TAG_W'($urandom);

    if ((heads.size() != 0) && (($urandom % 100) < release_pct)) begin
      pick            = heads[$urandom%heads.size()];
      i_release_valid = 1'b1;
      i_release_tag   = TAG_W'(pick);
    end

    if ((free_tags.size() != 0) && (($urandom % 100) < alloc_pct)) begin
      i_alloc_valid = 1'b1;
      i_alloc_tag   = TAG_W'(free_tags[$urandom%free_tags.size()]);
      i_alloc_id    = AXI_ID_W'($urandom % id_span);

      // now and then aim at the id whose tail is leaving in this cycle
      if (i_release_valid && (($urandom % 4) == 0)) begin
        i_alloc_id = model_id[i_release_tag];
      end
    end

    if (i_release_valid && i_alloc_valid && (i_alloc_id == model_id[i_release_tag])) begin
      key = int'(model_id[i_release_tag]);
      if (model_queue[key].size() == 1) same_cycle_tail++;
      else same_cycle_promote++;
    end
  endtask

  // apply the driven inputs to the model at the clock edge
  function automatic void model_step();
    int key;
    if (i_release_valid) begin
      key = int'(model_id[i_release_tag]);
      void'(model_queue[key].pop_front());
      model_active[i_release_tag] = 0;
    end
    if (i_alloc_valid) begin
      key = int'(i_alloc_id);
      model_active[i_alloc_tag] = 1;
      model_id[i_alloc_tag] = i_alloc_id;
      model_queue[key].push_back(int'(i_alloc_tag));
      if (model_queue[key].size() >= 8) long_chains++;
    end
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = DEFAULT_SEED;
    void'($urandom(seed));

    errors             = 0;
    checks             = 0;
    same_cycle_tail    = 0;
    same_cycle_promote = 0;
    long_chains        = 0;
    full_cycles        = 0;
    i_rst_n            = 1'b0;
    i_alloc_valid      = 1'b0;
    i_release_valid    = 1'b0;
    i_alloc_tag        = '0;
    i_alloc_id         = '0;
    i_release_tag      = '0;
    model_reset();

    repeat (3) @(posedge i_clk);
    #1 i_rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // phases: few ids and a full tag pool, many ids, then a drain
      case ((cycle / 5000) % 4)
        0: begin
          alloc_pct   = 80;
          release_pct = 40;
          id_span     = 4;
        end
        1: begin
          alloc_pct   = 60;
          release_pct = 60;
          id_span     = 256;
        end
        2: begin
          alloc_pct   = 50;
          release_pct = 50;
          id_span     = 2;
        end
        default: begin
          alloc_pct   = 10;
          release_pct = 90;
          id_span     = 8;
        end
      endcase

      // reset in mid-traffic, then go on from an empty state
      if (cycle == RESET_AT) begin
        i_rst_n         = 1'b0;
        i_alloc_valid   = 1'b0;
        i_release_valid = 1'b0;
        @(posedge i_clk);
        model_reset();
        #1 i_rst_n = 1'b1;
      end

      drive();
      @(posedge i_clk);
      model_step();
      #1 check_outputs();
    end

    if (same_cycle_tail == 0 || same_cycle_promote == 0 || long_chains == 0 || full_cycles == 0)
    begin
      $error(
          "coverage: tail release with same-id allocation %0d, promotion with allocation %0d, chains of eight %0d, full pool cycles %0d",
          same_cycle_tail, same_cycle_promote, long_chains, full_cycles);
      errors++;
    end

    if (errors != 0) $fatal(1, "FAIL clm_host_order_tb: %0d errors", errors);
    $display("PASS clm_host_order_tb");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "FAIL clm_host_order_tb: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
