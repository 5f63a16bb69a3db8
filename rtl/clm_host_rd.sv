module clm_host_rd
  import clm_pkg::*;
#(
    localparam int PAGE_LOG = 12
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,

    // allocated read, cycle 1
    input logic                i_accept_valid,
    input logic [   TAG_W-1:0] i_accept_tag,
    input logic [AXI_ID_W-1:0] i_accept_id,
    input logic [PAGE_LOG-1:0] i_accept_addr,
    input logic [         7:0] i_accept_len,
    input logic [         2:0] i_accept_size,
    input logic [         1:0] i_accept_burst,
    input logic [  SLOT_W-1:0] i_accept_slot,
    input logic [ LINES_W-1:0] i_accept_lines,

    // permission check, cycle 5
    input logic             i_check_valid,
    input logic [TAG_W-1:0] i_check_tag,
    input logic             i_check_fail,
    input logic [      1:0] i_check_resp,

    // read lines from memory
    input logic      i_ret_valid,
    input ret_line_t i_ret,

    // axi read data
    output logic                o_rvalid,
    input  logic                i_rready,
    output logic [AXI_ID_W-1:0] o_rid,
    output logic [  DATA_W-1:0] o_rdata,
    output logic [         1:0] o_rresp,
    output logic                o_rlast,
    output logic [ LEVEL_W-1:0] o_ruser,

    // tag and slots given back
    output logic             o_tag_free_valid,
    output logic [TAG_W-1:0] o_tag_free,
    output logic [SLOTS-1:0] o_slot_free
);

  localparam int SPAN_W = 15;
  localparam int LINE_W = PAGE_LOG - LINE_OFF_W;
  localparam int QUEUE = 2;
  localparam int SELECT_COPIES = 8;
  localparam int LANES_W = DATA_W / SELECT_COPIES;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    logic                last;
    logic [LEVEL_W-1:0]  user;
  } meta_t;

  typedef struct packed {
    meta_t             meta;
    logic [DATA_W-1:0] data;
  } beat_t;

  function automatic logic [PAGE_LOG-1:0] burst_span(input logic [7:0] len, input logic [2:0] size);
    logic [PAGE_LOG-1:0] size_mask;
    size_mask = ~({PAGE_LOG{1'b1}} << size);
    return PAGE_LOG'((SPAN_W'(len) << size) | SPAN_W'(size_mask));
  endfunction

  function automatic logic [PAGE_LOG-1:0] beat_next(input logic [PAGE_LOG-1:0] addr,
                                                    input logic [7:0] len, input logic [2:0] size,
                                                    input logic wrap);
    logic [PAGE_LOG-1:0] size_mask;
    logic [PAGE_LOG-1:0] span;
    logic [PAGE_LOG-1:0] next;
    size_mask = ~({PAGE_LOG{1'b1}} << size);
    span = burst_span(len, size);
    next = (addr & ~size_mask) + size_mask + 1'b1;
    if (wrap) next = (addr & ~span) | (next & span);
    return next;
  endfunction

  // lowest line of the burst
  function automatic logic [LINE_W-1:0] base_line(input logic [LINE_W-1:0] first,
                                                  input logic [7:0] len, input logic [2:0] size,
                                                  input logic wrap);
    if (!wrap) return first;
    return first & ~LINE_W'(burst_span(len, size) >> LINE_OFF_W);
  endfunction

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

  // per-read state
  logic [   TAGS-1:0][PAGE_LOG-1:0] addr_r;
  logic [   TAGS-1:0][         7:0] len_r;
  logic [   TAGS-1:0][         2:0] size_r;
  logic [   TAGS-1:0]               wrap_r;
  logic [   TAGS-1:0][  SLOT_W-1:0] slot_r;
  logic [   TAGS-1:0][ LINES_W-1:0] lines_r;
  logic [   TAGS-1:0]               checked_r;
  logic [   TAGS-1:0]               failed_r;
  logic [   TAGS-1:0][         1:0] resp_r;
  logic [   TAGS-1:0][ LINES_W-1:0] received_r;
  logic [   TAGS-1:0][ LEVEL_W-1:0] level_r;
  logic [  SLOTS-1:0]               line_error_r;

  // The bypass terms are kept per tag in registers, so the returned tag selects one bit
  // of each and the decision stays short from the return.
  logic [   TAGS-1:0]               bypass_allow_r;
  logic [   TAGS-1:0]               one_beat_r;

  // A bypassed read covers one line, so its base line is its own line and its second beat
  // address is known at accept. Both are kept per tag to keep the address arithmetic off the
  // path from the return.
  logic [   TAGS-1:0][PAGE_LOG-1:0] bypass_next_r;

  logic [  TAG_W-1:0]               ret_tag;
  logic                             ret_take;
  logic [LEVEL_W-1:0]               ret_level;

  assign ret_tag   = i_ret.tag;
  assign ret_take  = i_ret_valid && !i_stop;
  assign ret_level = (i_ret.level > level_r[ret_tag]) ? i_ret.level : level_r[ret_tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_r      <= '0;
      failed_r       <= '0;
      resp_r         <= '0;
      received_r     <= '0;
      level_r        <= '0;
      bypass_allow_r <= '0;
      one_beat_r     <= '0;
    end else begin
      if (ret_take) begin
        received_r[ret_tag] <= received_r[ret_tag] + 1'b1;
        level_r[ret_tag]    <= ret_level;
      end
      if (i_check_valid) begin
        checked_r[i_check_tag] <= 1'b1;
        failed_r[i_check_tag]  <= i_check_fail;
        resp_r[i_check_tag]    <= i_check_resp;
        bypass_allow_r[i_check_tag] <= !i_check_fail && (lines_r[i_check_tag] == LINES_W'(1));
      end
      if (i_accept_valid) begin
        checked_r[i_accept_tag]  <= 1'b0;
        failed_r[i_accept_tag]   <= 1'b0;
        received_r[i_accept_tag] <= '0;
        level_r[i_accept_tag]    <= '0;
        bypass_allow_r[i_accept_tag] <= 1'b0;
        one_beat_r[i_accept_tag] <= (i_accept_len == '0);
      end
    end
  end

  // burst shape and line errors hold no control state
  always_ff @(posedge i_clk) begin
    if (i_accept_valid) begin
      addr_r[i_accept_tag] <= i_accept_addr;
      len_r[i_accept_tag] <= i_accept_len;
      size_r[i_accept_tag] <= i_accept_size;
      wrap_r[i_accept_tag] <= (i_accept_burst == AXI_BURST_WRAP);
      slot_r[i_accept_tag] <= i_accept_slot;
      lines_r[i_accept_tag] <= i_accept_lines;
      bypass_next_r[i_accept_tag] <= beat_next(
          i_accept_addr, i_accept_len, i_accept_size, (i_accept_burst == AXI_BURST_WRAP)
      );
    end
    if (ret_take) line_error_r[i_ret.slot] <= i_ret.error;
  end

  // burst being returned
  logic                 serve_valid_r;
  logic  [   TAG_W-1:0] serve_tag_r;
  logic  [         7:0] serve_beat_r;
  logic  [PAGE_LOG-1:0] serve_addr_r;
  logic  [         7:0] serve_len_r;
  logic  [         2:0] serve_size_r;
  logic                 serve_wrap_r;
  logic  [  LINE_W-1:0] serve_base_line_r;
  logic  [  SLOT_W-1:0] serve_slot_r;
  logic  [ LINES_W-1:0] serve_lines_r;
  logic                 serve_failed_r;
  logic  [         1:0] serve_resp_r;
  logic  [ LEVEL_W-1:0] serve_level_r;
  logic  [AXI_ID_W-1:0] serve_id_r;

  // beat in the reorder buffer read
  logic                 read_valid_r;
  logic                 read_zero_r;
  meta_t                read_meta_r;
  logic  [  DATA_W-1:0] buffer_data;
  beat_t                read_beat;

  // output queue
  logic  [   QUEUE-1:0] queue_valid_r;
  beat_t [   QUEUE-1:0] queue_r;

  // ready bursts
  logic  [    TAGS-1:0] ready;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      ready[t] = head[t] && checked_r[t] && (failed_r[t] || (received_r[t] == lines_r[t])) &&
          !(serve_valid_r && (serve_tag_r == TAG_W'(t)));
    end
  end

  // beat issue
  logic [LINES_W-1:0] line;
  logic [ SLOT_W-1:0] buffer_slot;
  logic               last;
  logic               r_accept;
  logic               credit;
  logic               issue;
  logic               serve_free;

  always_comb begin
    line = LINES_W'(serve_addr_r[PAGE_LOG-1:LINE_OFF_W] - serve_base_line_r);
    buffer_slot = serve_slot_r + SLOT_W'(line);
    last = (serve_beat_r == serve_len_r);
    r_accept = o_rvalid && i_rready;

    // room for the beat after what leaves this cycle
    credit = (32'(queue_valid_r[0]) + 32'(queue_valid_r[1]) + 32'(read_valid_r) - 32'(r_accept)) <= 1;
    issue = serve_valid_r && credit && !i_stop;
    serve_free = !serve_valid_r || (issue && last);
  end

  // next burst
  logic [ TAGS-1:0] pick_grant;
  logic [TAG_W-1:0] pick;
  logic             pick_valid;
  logic             pick_load;

  clm_rr_arb #(
      .N(TAGS)
  ) u_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ready),
      .i_update   (pick_load),
      .o_grant    (pick_grant),
      .o_grant_idx(pick),
      .o_valid    (pick_valid)
  );

  assign pick_load = serve_free && pick_valid && !i_stop;

  // an idle channel takes a single-line read straight from the return
  logic  bypass;
  logic  bypass_more;
  beat_t bypass_beat;

  always_comb begin
    bypass = ret_take && head[ret_tag] && bypass_allow_r[ret_tag] && !serve_valid_r &&
        !read_valid_r && !queue_valid_r[0] && !pick_valid;
    bypass_more = bypass && !one_beat_r[ret_tag];
    bypass_beat.meta.tag = ret_tag;
    bypass_beat.meta.id = id[ret_tag];
    bypass_beat.meta.resp = i_ret.error ? RESP_SLVERR : RESP_OKAY;
    bypass_beat.meta.last = one_beat_r[ret_tag];
    bypass_beat.meta.user = ret_level;
    bypass_beat.data = i_ret.data;
  end

  // The returned tag and the pick each read their own copy of the burst shape, so that the
  // bypass decision, which comes late from the return, only chooses between the two. A bypassed
  // read is a good single-line read returned on its own slot.
  logic [PAGE_LOG-1:0] ret_addr;
  logic [         7:0] ret_len;
  logic [         2:0] ret_size;
  logic                ret_wrap;

  always_comb begin
    ret_addr = addr_r[ret_tag];
    ret_len  = len_r[ret_tag];
    ret_size = size_r[ret_tag];
    ret_wrap = wrap_r[ret_tag];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      serve_valid_r <= 1'b0;
    end else if (pick_load || bypass_more) begin
      serve_valid_r <= 1'b1;
    end else if (issue && last) begin
      serve_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bypass_more) begin
      serve_tag_r <= ret_tag;
      serve_len_r <= ret_len;
      serve_size_r <= ret_size;
      serve_wrap_r <= ret_wrap;
      serve_base_line_r <= ret_addr[PAGE_LOG-1:LINE_OFF_W];
      serve_slot_r <= i_ret.slot;
      serve_lines_r <= LINES_W'(1);
      serve_failed_r <= 1'b0;
      serve_resp_r <= RESP_OKAY;
      serve_id_r <= id[ret_tag];
      serve_beat_r <= 8'd1;
      serve_addr_r <= bypass_next_r[ret_tag];
      serve_level_r <= ret_level;
    end else if (pick_load) begin
      serve_tag_r <= pick;
      serve_len_r <= len_r[pick];
      serve_size_r <= size_r[pick];
      serve_wrap_r <= wrap_r[pick];
      serve_base_line_r <= base_line(
          addr_r[pick][PAGE_LOG-1:LINE_OFF_W], len_r[pick], size_r[pick], wrap_r[pick]
      );
      serve_slot_r <= slot_r[pick];
      serve_lines_r <= lines_r[pick];
      serve_failed_r <= failed_r[pick];
      serve_resp_r <= resp_r[pick];
      serve_id_r <= id[pick];
      serve_beat_r <= '0;
      serve_addr_r <= addr_r[pick];
      serve_level_r <= level_r[pick];
    end else if (issue) begin
      serve_beat_r <= serve_beat_r + 1'b1;
      serve_addr_r <= beat_next(serve_addr_r, serve_len_r, serve_size_r, serve_wrap_r);
    end
  end

  // reorder buffer
  clm_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(SLOTS)
  ) u_reorder_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (ret_take),
      .i_wr_addr(i_ret.slot),
      .i_wr_data(i_ret.data),
      .i_rd_en  (issue && !serve_failed_r),
      .i_rd_addr(buffer_slot),
      .o_rd_data(buffer_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      read_zero_r <= serve_failed_r;
      read_meta_r.tag <= serve_tag_r;
      read_meta_r.id <= serve_id_r;
      read_meta_r.resp <= serve_failed_r ? serve_resp_r : (line_error_r[buffer_slot] ? RESP_SLVERR : RESP_OKAY);
      read_meta_r.last <= last;
      read_meta_r.user <= serve_failed_r ? '0 : serve_level_r;
    end
  end

  assign read_beat = '{meta: read_meta_r, data: read_zero_r ? '0 : buffer_data};

  // output queue, with the buffer read presented directly while the queue is empty
  beat_t out_beat;
  logic  pop_queue;
  logic  push_read;
  logic  push_bypass;
  beat_t push_beat;

  always_comb begin
    out_beat    = queue_valid_r[0] ? queue_r[0] : read_beat;
    pop_queue   = r_accept && queue_valid_r[0];
    push_read   = read_valid_r && !(r_accept && !queue_valid_r[0]);
    push_bypass = bypass;
    push_beat   = push_bypass ? bypass_beat : read_beat;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
    end else begin
      if (pop_queue) begin
        queue_valid_r[0] <= queue_valid_r[1] || push_read || push_bypass;
        queue_valid_r[1] <= queue_valid_r[1] && (push_read || push_bypass);
      end else if (push_read || push_bypass) begin
        queue_valid_r[0] <= 1'b1;
        queue_valid_r[1] <= queue_valid_r[0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop_queue) begin
      queue_r[0] <= queue_valid_r[1] ? queue_r[1] : push_beat;
      queue_r[1] <= push_beat;
    end else if (push_read || push_bypass) begin
      if (queue_valid_r[0]) begin
        queue_r[1] <= push_beat;
      end else begin
        queue_r[0] <= push_beat;
      end
    end
  end

  // Each group of data lanes has its own copy of the output select, computed a cycle ahead, so
  // that no select fans out to every lane. The keep attribute stops synthesis from merging the
  // copies back into one register.
  logic                                  show_queue_nxt;
  logic                                  show_buffer_nxt;
  logic [SELECT_COPIES-1:0]              show_queue_r;
  logic [SELECT_COPIES-1:0]              show_buffer_r;
  logic [SELECT_COPIES-1:0][LANES_W-1:0] queue_lanes;
  logic [SELECT_COPIES-1:0][LANES_W-1:0] buffer_lanes;
  logic [SELECT_COPIES-1:0][LANES_W-1:0] out_lanes;

  always_comb begin
    show_queue_nxt  = push_read || push_bypass || (pop_queue ? queue_valid_r[1] : queue_valid_r[0]);
    show_buffer_nxt = !show_queue_nxt && issue && !serve_failed_r;
  end

  for (genvar c = 0; c < SELECT_COPIES; c++) begin : g_select
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        show_queue_r[c]  <= 1'b0;
        show_buffer_r[c] <= 1'b0;
      end else begin
        show_queue_r[c]  <= show_queue_nxt;
        show_buffer_r[c] <= show_buffer_nxt;
      end
    end

    assign queue_lanes[c] = queue_r[0].data[c*LANES_W+:LANES_W];
    assign buffer_lanes[c] = buffer_data[c*LANES_W+:LANES_W];
    assign out_lanes[c] = (queue_lanes[c] & {LANES_W{show_queue_r[c]}}) |
        (buffer_lanes[c] & {LANES_W{show_buffer_r[c]}});
  end

  assign o_rvalid = (queue_valid_r[0] || read_valid_r) && !i_stop;
  assign o_rid    = out_beat.meta.id;
  assign o_rdata  = out_lanes;
  assign o_rresp  = out_beat.meta.resp;
  assign o_rlast  = out_beat.meta.last;
  assign o_ruser  = out_beat.meta.user;

  // the id chain and the slots move on once the last beat has left the buffer
  logic                 release_from_serve;
  logic [   SLOT_W-1:0] release_slot;
  logic [  LINES_W-1:0] release_lines;
  logic [MAX_LINES-1:0] release_need;
  logic [  2*SLOTS-1:0] release_span;
  logic [    SLOTS-1:0] release_mask;

  always_comb begin
    release_from_serve = issue && last;
    release_valid      = release_from_serve || (bypass && !bypass_more);
    release_tag        = release_from_serve ? serve_tag_r : ret_tag;
    release_slot       = release_from_serve ? serve_slot_r : i_ret.slot;
    release_lines      = release_from_serve ? serve_lines_r : LINES_W'(1);
    release_need       = ~({MAX_LINES{1'b1}} << release_lines);

    // a run of slots may wrap past the last slot
    release_span       = (2 * SLOTS)'(release_need) << release_slot;
    release_mask       = release_span[SLOTS-1:0] | release_span[2*SLOTS-1:SLOTS];
  end

  // The slots reach the request stage a cycle after the release, because the pick and the
  // bypass decision behind the mask are too deep for the port budget.
  logic [SLOTS-1:0] slot_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r <= '0;
    end else begin
      slot_free_r <= release_valid ? release_mask : '0;
    end
  end

  assign o_slot_free = slot_free_r;

  // The tag goes back only with the last beat at the host, so that beats waiting in the
  // output queue count against the 64 reads a port holds.
  assign o_tag_free_valid = r_accept && out_beat.meta.last;
  assign o_tag_free = out_beat.meta.tag;

`ifndef SYNTHESIS
  logic [TAGS-1:0] bypass_allow;
  logic [TAGS-1:0] one_beat;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      bypass_allow[t] = checked_r[t] && !failed_r[t] && (lines_r[t] == LINES_W'(1));
      one_beat[t] = (len_r[t] == '0);
    end
  end

  a_bypass_allow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((bypass_allow_r ^ bypass_allow) & active) == '0 && ((one_beat_r ^ one_beat) & active) == '0)
  else $error("clm_host_rd: bypass terms out of step with the read state");

  a_bypass_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass_more |-> (bypass_next_r[ret_tag] == beat_next(
      ret_addr, ret_len, ret_size, ret_wrap
  )) && (base_line(
      ret_addr[PAGE_LOG-1:LINE_OFF_W], ret_len, ret_size, ret_wrap
  ) == ret_addr[PAGE_LOG-1:LINE_OFF_W]))
  else $error("clm_host_rd: bypassed read shape differs from its burst");

  a_ret_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ret_take |-> (active[ret_tag] && checked_r[ret_tag] && !failed_r[ret_tag] &&
                    (received_r[ret_tag] < lines_r[ret_tag])))
  else $error("clm_host_rd: read line for a tag that waits for none");

  a_ret_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ret_take |-> ((i_ret.slot - slot_r[ret_tag]) < SLOT_W'(lines_r[ret_tag])))
  else $error("clm_host_rd: read line outside the slots of its tag");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (push_read || push_bypass) |-> !queue_valid_r[1] || pop_queue);

  a_bypass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bypass && (push_read || pick_load)));

  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rid
  ) && $stable(
      o_rdata
  ) && $stable(
      o_rresp
  ) && $stable(
      o_rlast
  ) && $stable(
      o_ruser
  ));

  a_show_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      show_queue_r == {SELECT_COPIES{queue_valid_r[0]}})
  else $error("clm_host_rd: output select copy differs from the queue state");

  a_show_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      show_buffer_r == {SELECT_COPIES{read_valid_r && !read_zero_r && !queue_valid_r[0]}})
  else $error("clm_host_rd: output select copy differs from the buffer read");

  a_rdata :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rvalid |-> (o_rdata == out_beat.data))
  else $error("clm_host_rd: output data differs from the output beat");

  a_bypass_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass |-> !failed_r[ret_tag] && (lines_r[ret_tag] == LINES_W'(1)))
  else $error("clm_host_rd: bypass of a failed or multi-line read");

  a_bypass_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass |-> (i_ret.slot == slot_r[ret_tag]))
  else $error("clm_host_rd: single-line read returned off its slot");

  a_slot_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_free_r & (release_valid ? release_mask : '0)) == '0)
  else $error("clm_host_rd: slot released in two cycles in a row");

  a_pick_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_load |-> pick_grant[pick]);
`endif

endmodule
