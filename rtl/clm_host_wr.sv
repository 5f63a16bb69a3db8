module clm_host_wr
  import clm_pkg::*;
#(
    parameter  int NUM_PORTS = 8,
    localparam int PAGE_LOG  = 12
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,

    // allocated write, cycle 1
    input logic                i_accept_valid,
    input logic [   TAG_W-1:0] i_accept_tag,
    input logic [AXI_ID_W-1:0] i_accept_id,
    input logic [PAGE_LOG-1:0] i_accept_addr,
    input logic [         7:0] i_accept_len,
    input logic [         2:0] i_accept_size,
    input logic [         1:0] i_accept_burst,
    input logic [  SLOT_W-1:0] i_accept_slot,
    input logic [ LINES_W-1:0] i_accept_lines,
    input logic                i_accept_burst_error,

    // axi write data and response
    input  logic                i_wvalid,
    output logic                o_wready,
    input  logic [  DATA_W-1:0] i_wdata,
    input  logic [  STRB_W-1:0] i_wstrb,
    input  logic                i_wlast,
    output logic                o_bvalid,
    input  logic                i_bready,
    output logic [AXI_ID_W-1:0] o_bid,
    output logic [         1:0] o_bresp,
    output logic [ LEVEL_W-1:0] o_buser,

    // permission check, cycle 5
    input logic             i_check_valid,
    input logic [TAG_W-1:0] i_check_tag,
    input logic             i_check_fail,
    input logic [      1:0] i_check_resp,

    // all data of a write in the buffer
    output logic             o_done_valid,
    output logic [TAG_W-1:0] o_done_tag,
    output logic [ TAGS-1:0] o_done,

    // lines handed to memory
    input logic  [NUM_PORTS-1:0] i_wack_valid,
    input wack_t [NUM_PORTS-1:0] i_wack,

    // write buffer pulls
    input  logic                i_pull_valid,
    input  logic   [SLOT_W-1:0] i_pull_slot,
    output wline_t              o_pull_data,

    // tag and slots given back
    output logic             o_tag_free_valid,
    output logic [TAG_W-1:0] o_tag_free,
    output logic [SLOTS-1:0] o_slot_free
);

  localparam int SPAN_W = 15;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [PAGE_LOG-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic                wrap;
    logic [SLOT_W-1:0]   slot;
    logic                discard;
  } burst_t;

  localparam int BURST_W = $bits(burst_t);

  // write bursts in aw order
  burst_t burst_in;
  burst_t burst;
  logic burst_pop;
  logic bursts_empty;
  logic bursts_full;
  // one burst per write tag, so the count is never needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(TAGS+1)-1:0] bursts_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign burst_in = '{
          tag: i_accept_tag,
          addr: i_accept_addr,
          len: i_accept_len,
          size: i_accept_size,
          wrap: (i_accept_burst == AXI_BURST_WRAP),
          slot: i_accept_slot,
          discard: i_accept_burst_error
      };

  clm_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(TAGS)
  ) u_bursts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_accept_valid),
      .i_data (burst_in),
      .o_full (bursts_full),
      .i_pop  (burst_pop),
      .o_data (burst),
      .o_empty(bursts_empty),
      .o_count(bursts_count)
  );

  // beat address
  logic [                  7:0] beat_r;
  logic [         PAGE_LOG-1:0] beat_addr_r;
  logic [         PAGE_LOG-1:0] addr;
  logic [         PAGE_LOG-1:0] size_mask;
  logic [         PAGE_LOG-1:0] span;
  logic [         PAGE_LOG-1:0] next_addr;
  logic [PAGE_LOG-1:LINE_OFF_W] base_line;
  logic [          LINES_W-1:0] line;
  logic                         last;
  logic                         revisit;

  always_comb begin
    addr = (beat_r == '0) ? burst.addr : beat_addr_r;
    size_mask = ~({PAGE_LOG{1'b1}} << burst.size);
    span = PAGE_LOG'((SPAN_W'(burst.len) << burst.size) | SPAN_W'(size_mask));
    next_addr = (addr & ~size_mask) + size_mask + 1'b1;
    if (burst.wrap) next_addr = (addr & ~span) | (next_addr & span);
    base_line = burst.wrap ? (burst.addr[PAGE_LOG-1:LINE_OFF_W] & ~span[PAGE_LOG-1:LINE_OFF_W]) :
        burst.addr[PAGE_LOG-1:LINE_OFF_W];
    line = LINES_W'(addr[PAGE_LOG-1:LINE_OFF_W] - base_line);
    last = (beat_r == burst.len);

    // a wrap over several lines that starts inside a line comes back to that line
    revisit = burst.wrap && !burst.discard && (span[PAGE_LOG-1:LINE_OFF_W] != '0) &&
        (burst.addr[LINE_OFF_W-1:0] != '0);
  end

  logic w_accept;

  assign o_wready  = !bursts_empty && !i_stop;
  assign w_accept  = i_wvalid && o_wready;
  assign burst_pop = w_accept && last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (w_accept) begin
      beat_r <= last ? '0 : beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_accept) beat_addr_r <= next_addr;
  end

  // line accumulator and the held first line of a wrap
  logic               merge_valid_r;
  logic               merge_final_r;
  logic               merge_first_r;
  logic [LINES_W-1:0] merge_line_r;
  logic [  TAG_W-1:0] merge_tag_r;
  logic [ SLOT_W-1:0] merge_slot_r;
  logic               merge_discard_r;
  logic [ DATA_W-1:0] merge_data_r;
  logic [ STRB_W-1:0] merge_strb_r;
  logic               hold_valid_r;
  logic [LINES_W-1:0] hold_line_r;
  logic [ DATA_W-1:0] hold_data_r;
  logic [ STRB_W-1:0] hold_strb_r;

  logic               same_line;
  logic               leave_line;
  logic               to_hold;
  logic               from_hold;
  logic               flush;
  logic [ DATA_W-1:0] base_data;
  logic [ STRB_W-1:0] base_strb;
  logic [ DATA_W-1:0] lane_mask;
  logic [ DATA_W-1:0] merged_data;
  logic [ STRB_W-1:0] merged_strb;

  always_comb begin
    same_line  = merge_valid_r && !merge_final_r && (merge_line_r == line);
    leave_line = w_accept && merge_valid_r && !merge_final_r && !same_line;
    to_hold    = leave_line && merge_first_r && revisit;
    from_hold  = w_accept && !same_line && hold_valid_r && (hold_line_r == line);
    flush      = merge_valid_r && (merge_final_r || (leave_line && !to_hold));

    base_data  = '0;
    base_strb  = '0;
    if (same_line) begin
      base_data = merge_data_r;
      base_strb = merge_strb_r;
    end else if (from_hold) begin
      base_data = hold_data_r;
      base_strb = hold_strb_r;
    end

    for (int b = 0; b < STRB_W; b++) begin
      lane_mask[b*8+:8] = {8{i_wstrb[b]}};
    end
    merged_data = (base_data & ~lane_mask) | (i_wdata & lane_mask);
    merged_strb = base_strb | i_wstrb;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_valid_r <= 1'b0;
      merge_final_r <= 1'b0;
      hold_valid_r  <= 1'b0;
    end else begin
      if (w_accept) begin
        merge_valid_r <= 1'b1;
        merge_final_r <= last;
      end else if (merge_final_r) begin
        merge_valid_r <= 1'b0;
        merge_final_r <= 1'b0;
      end

      if (to_hold) begin
        hold_valid_r <= 1'b1;
      end else if (from_hold || burst_pop) begin
        hold_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_accept) begin
      merge_first_r   <= same_line ? merge_first_r : (beat_r == '0);
      merge_line_r    <= line;
      merge_tag_r     <= burst.tag;
      merge_slot_r    <= burst.slot;
      merge_discard_r <= burst.discard;
      merge_data_r    <= merged_data;
      merge_strb_r    <= merged_strb;
    end
    if (to_hold) begin
      hold_line_r <= merge_line_r;
      hold_data_r <= merge_data_r;
      hold_strb_r <= merge_strb_r;
    end
  end

  assign o_done_valid = merge_valid_r && merge_final_r;
  assign o_done_tag   = merge_tag_r;

  // write buffer
  wline_t buffer_line;

  assign buffer_line = '{strb: merge_strb_r, data: merge_data_r};

  clm_ram_1r1w #(
      .WIDTH(WLINE_W),
      .DEPTH(SLOTS)
  ) u_write_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (flush && !merge_discard_r),
      .i_wr_addr(merge_slot_r + SLOT_W'(merge_line_r)),
      .i_wr_data(buffer_line),
      .i_rd_en  (i_pull_valid),
      .i_rd_addr(i_pull_slot),
      .o_rd_data(o_pull_data)
  );

  // id chains
  logic [ TAGS-1:0]               active;
  logic [ TAGS-1:0]               head;
  logic [ TAGS-1:0][AXI_ID_W-1:0] id;
  logic                           release_valid;
  logic [TAG_W-1:0]               release_tag;

  clm_host_order u_order (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc_valid  (i_accept_valid),
      .i_alloc_tag    (i_accept_tag),
      .i_alloc_id     (i_accept_id),
      .i_release_valid(release_valid),
      .i_release_tag  (release_tag),
      .o_active       (active),
      .o_head         (head),
      .o_id           (id)
  );

  // per-write state
  logic [ TAGS-1:0]              checked_r;
  logic [ TAGS-1:0]              failed_r;
  logic [ TAGS-1:0][        1:0] resp_r;
  logic [ TAGS-1:0]              done_r;
  logic [ TAGS-1:0][LINES_W-1:0] acked_r;
  logic [ TAGS-1:0][LINES_W-1:0] lines_r;
  logic [ TAGS-1:0][ SLOT_W-1:0] slot_r;
  logic [ TAGS-1:0][LEVEL_W-1:0] level_r;

  logic [ TAGS-1:0][LINES_W-1:0] acked_nxt;
  logic [ TAGS-1:0][LEVEL_W-1:0] level_nxt;
  logic [SLOTS-1:0]              wack_slots;
  logic [ TAGS-1:0]              ready;

  always_comb begin
    wack_slots = '0;
    for (int t = 0; t < TAGS; t++) begin
      acked_nxt[t] = acked_r[t];
      level_nxt[t] = level_r[t];
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_wack_valid[p] && (i_wack[p].tag == TAG_W'(t))) begin
          acked_nxt[t] = acked_nxt[t] + 1'b1;
          if (i_wack[p].level > level_nxt[t]) level_nxt[t] = i_wack[p].level;
        end
      end
      ready[t] = head[t] && checked_r[t] && done_r[t] &&
          (failed_r[t] || (acked_r[t] == lines_r[t]));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_wack_valid[p]) wack_slots[i_wack[p].slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_r <= '0;
      failed_r  <= '0;
      resp_r    <= '0;
      done_r    <= '0;
      acked_r   <= '0;
      lines_r   <= '0;
      slot_r    <= '0;
      level_r   <= '0;
    end else begin
      acked_r <= acked_nxt;
      level_r <= level_nxt;
      if (o_done_valid) done_r[o_done_tag] <= 1'b1;
      if (i_check_valid) begin
        checked_r[i_check_tag] <= 1'b1;
        failed_r[i_check_tag]  <= i_check_fail;
        resp_r[i_check_tag]    <= i_check_resp;
      end
      if (i_accept_valid) begin
        checked_r[i_accept_tag] <= 1'b0;
        failed_r[i_accept_tag]  <= 1'b0;
        done_r[i_accept_tag]    <= 1'b0;
        acked_r[i_accept_tag]   <= '0;
        lines_r[i_accept_tag]   <= i_accept_lines;
        slot_r[i_accept_tag]    <= i_accept_slot;
        level_r[i_accept_tag]   <= '0;
      end
    end
  end

  assign o_done = done_r;

  // write response
  logic                b_valid_r;
  logic [   TAG_W-1:0] b_tag_r;
  logic [AXI_ID_W-1:0] b_id_r;
  logic [         1:0] b_resp_r;
  logic [ LEVEL_W-1:0] b_user_r;
  logic                b_accept;
  logic                b_load;
  // the index output names the pick
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    TAGS-1:0] pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   TAG_W-1:0] pick;
  logic                pick_valid;

  clm_rr_arb #(
      .N(TAGS)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ready),
      .i_update   (b_load),
      .o_grant    (pick_grant),
      .o_grant_idx(pick),
      .o_valid    (pick_valid)
  );

  assign o_bvalid = b_valid_r && !i_stop;
  assign b_accept = o_bvalid && i_bready;
  assign b_load   = (!b_valid_r || b_accept) && pick_valid && !i_stop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (b_load) begin
      b_valid_r <= 1'b1;
    end else if (b_accept) begin
      b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_load) begin
      b_tag_r  <= pick;
      b_id_r   <= id[pick];
      b_resp_r <= failed_r[pick] ? resp_r[pick] : RESP_OKAY;
      b_user_r <= level_r[pick];
    end
  end

  assign o_bid   = b_id_r;
  assign o_bresp = b_resp_r;
  assign o_buser = b_user_r;

  // a failed write gives back its whole run, a good one gives back each line at its notice
  logic [MAX_LINES-1:0] pick_need;
  logic [  2*SLOTS-1:0] pick_span;
  logic [    SLOTS-1:0] pick_mask;
  logic [    SLOTS-1:0] failed_free_r;

  assign pick_need = ~({MAX_LINES{1'b1}} << lines_r[pick]);
  assign pick_span = (2 * SLOTS)'(pick_need) << slot_r[pick];
  assign pick_mask = pick_span[SLOTS-1:0] | pick_span[2*SLOTS-1:SLOTS];
  assign release_valid = b_load;
  assign release_tag = pick;

  // The run of a failed write leaves a cycle after its pick, because the ready vector and the
  // pick behind its mask are too deep for the port budget.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_free_r <= '0;
    end else begin
      failed_free_r <= (b_load && failed_r[pick]) ? pick_mask : '0;
    end
  end

  assign o_slot_free = wack_slots | failed_free_r;

  // the tag goes back with the b handshake, so that a waiting b counts against the 64 writes
  assign o_tag_free_valid = b_accept;
  assign o_tag_free = b_tag_r;

`ifndef SYNTHESIS
  a_bursts_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept_valid |-> !bursts_full);

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_accept |-> (i_wlast == last))
  else $error("clm_host_wr: WLAST does not match AWLEN");

  a_hold_merged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_pop && !burst.discard |-> !hold_valid_r || from_hold)
  else $error("clm_host_wr: wrap burst ended with its first line held");

  a_line_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_accept && !burst.discard |-> (32'(line) < MAX_LINES));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wack_check
    a_wack_good :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
        i_wack_valid[p] |-> (active[i_wack[p].tag] && checked_r[i_wack[p].tag] &&
                             !failed_r[i_wack[p].tag] && (acked_r[i_wack[p].tag] <
                                                          lines_r[i_wack[p].tag])))
    else $error("clm_host_wr: write notice for a tag without a line waiting");

    for (genvar q = p + 1; q < NUM_PORTS; q++) begin : g_pair
      a_wack_slots_apart :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_wack_valid[p] && i_wack_valid[q] |-> (i_wack[p].slot != i_wack[q].slot))
      else $error("clm_host_wr: two write notices for one slot in a cycle");
    end
  end

  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      o_bvalid && !i_bready |=> o_bvalid && $stable(
      {o_bid, o_bresp, o_buser}
  ));

  a_check_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check_valid |-> (active[i_check_tag] && !checked_r[i_check_tag]))
  else $error("clm_host_wr: permission check for a write that is not waiting for one");

  a_failed_free_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (failed_free_r & wack_slots) == '0)
  else $error("clm_host_wr: slot of a failed write noticed by memory");

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid |-> active[o_done_tag] && !done_r[o_done_tag]);
`endif

endmodule
