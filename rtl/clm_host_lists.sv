module clm_host_lists
  import clm_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int DEV_AW = 42
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,

    // request after its permission check, cycle 6
    input logic               i_new_valid,
    input logic               i_new_link,
    input logic               i_new_write,
    input logic [  TAG_W-1:0] i_new_tag,
    input logic               i_new_epoch,
    input logic [ SLOT_W-1:0] i_new_slot,
    input logic               i_new_split,
    input logic [ PORT_W-1:0] i_new_port0,
    input logic [LINES_W-1:0] i_new_lines0,
    // the small build drops the upper address bits, which are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LINE_AW-1:0] i_new_local0,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ PORT_W-1:0] i_new_port1,
    input logic [LINES_W-1:0] i_new_lines1,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LINE_AW-1:0] i_new_local1,
    /* verilator lint_on UNUSEDSIGNAL */

    // all data of a write in the buffer
    input logic             i_done_valid,
    input logic [TAG_W-1:0] i_done_tag,

    // ingress queue heads
    output logic   [NUM_PORTS-1:0]               o_head_valid,
    output piece_t [NUM_PORTS-1:0]               o_head,
    input  logic   [NUM_PORTS-1:0]               i_adm_valid,
    input  logic   [NUM_PORTS-1:0]               i_adm_last,
    output logic   [NUM_PORTS-1:0][QLINES_W-1:0] o_queued_lines,

    // per epoch, a head partly admitted
    output logic [1:0] o_partial_busy
);

  localparam int LOCAL_W = DEV_AW - LINE_OFF_W;
  localparam int REQ_W = TAG_W + 1;
  localparam int REQS = 2 * TAGS;
  localparam int NODE_W = REQ_W + 1;
  localparam int NODES = 2 * REQS;
  // Four front pieces, so that a host taking a line a cycle at two ports keeps a head at each
  // while the one refill read a cycle alternates between them.
  localparam int FRONT = 4;
  localparam int FRONT_SLOTS = FRONT + 1;
  localparam int FRONT_CNT_W = $clog2(FRONT + 1);
  localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // both pieces of a request, written once after the check
  typedef struct packed {
    logic [LOCAL_W-1:0] local0;
    logic [LINES_W-1:0] lines0;
    logic [LOCAL_W-1:0] local1;
    logic [LINES_W-1:0] lines1;
    logic [SLOT_W-1:0]  slot;
    logic               epoch;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // a node is one piece, numbered {write, tag, piece index}
  function automatic logic [NODE_W-1:0] node_of(input logic write, input logic [TAG_W-1:0] tag,
                                                input logic index);
    return {write, tag, index};
  endfunction

  function automatic piece_t piece_of(input entry_t entry, input logic write,
                                      input logic [TAG_W-1:0] tag, input logic index);
    piece_t piece;
    piece.write     = write;
    piece.epoch     = entry.epoch;
    piece.tag       = tag;
    piece.lines     = index ? entry.lines1 : entry.lines0;
    piece.slot      = entry.slot + (index ? SLOT_W'(entry.lines0) : '0);
    piece.line_addr = LINE_AW'(index ? entry.local1 : entry.local0);
    return piece;
  endfunction

  // new request
  entry_t new_entry;

  assign new_entry = '{
          local0: LOCAL_W'(i_new_local0),
          lines0: i_new_lines0,
          local1: LOCAL_W'(i_new_local1),
          lines1: i_new_split ? i_new_lines1 : '0,
          slot: i_new_slot,
          epoch: i_new_epoch
      };

  // writes waiting for their data, with where their pieces go
  logic [TAGS-1:0]              wait_r;
  logic [TAGS-1:0]              wait_split_r;
  logic [TAGS-1:0][ PORT_W-1:0] wait_port0_r;
  logic [TAGS-1:0][ PORT_W-1:0] wait_port1_r;
  logic [TAGS-1:0][LINES_W-1:0] wait_lines0_r;
  logic [TAGS-1:0][LINES_W-1:0] wait_lines1_r;
  logic                         late_link;
  logic                         new_wait;

  assign late_link = i_done_valid && wait_r[i_done_tag] && !i_stop;
  assign new_wait  = i_new_valid && !i_new_link && !i_stop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      if (late_link) wait_r[i_done_tag] <= 1'b0;
      if (new_wait) wait_r[i_new_tag] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_wait) begin
      wait_split_r[i_new_tag]  <= i_new_split;
      wait_port0_r[i_new_tag]  <= i_new_port0;
      wait_port1_r[i_new_tag]  <= i_new_port1;
      wait_lines0_r[i_new_tag] <= i_new_lines0;
      wait_lines1_r[i_new_tag] <= i_new_lines1;
    end
  end

  // pieces arriving at each port
  logic   [NUM_PORTS-1:0]              new_to;
  logic   [NUM_PORTS-1:0]              new_index;
  piece_t [NUM_PORTS-1:0]              new_piece;
  logic   [NUM_PORTS-1:0]              late_to;
  logic   [NUM_PORTS-1:0]              late_index;
  logic   [NUM_PORTS-1:0][LINES_W-1:0] late_lines;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      new_index[p] = i_new_split && (i_new_port1 == PORT_W'(p));
      new_to[p]    = i_new_valid && i_new_link && !i_stop &&
          ((i_new_port0 == PORT_W'(p)) || new_index[p]);
      new_piece[p] = piece_of(new_entry, i_new_write, i_new_tag, new_index[p]);

      late_index[p] = wait_split_r[i_done_tag] && (wait_port1_r[i_done_tag] == PORT_W'(p));
      late_to[p] = late_link && ((wait_port0_r[i_done_tag] == PORT_W'(p)) || late_index[p]);
      late_lines[p] = late_index[p] ? wait_lines1_r[i_done_tag] : wait_lines0_r[i_done_tag];
    end
  end

  // per-port state, without last cycle's admission
  logic   [NUM_PORTS-1:0][FRONT_SLOTS-1:0] front_valid_r;
  piece_t [NUM_PORTS-1:0][FRONT_SLOTS-1:0] front_r;
  logic   [NUM_PORTS-1:0][     NODE_W-1:0] spare_node_r;
  logic   [NUM_PORTS-1:0][    LINES_W-1:0] admitted_r;
  logic   [NUM_PORTS-1:0]                  rest_valid_r;
  logic   [NUM_PORTS-1:0][     NODE_W-1:0] rest_first_r;
  logic   [NUM_PORTS-1:0][     NODE_W-1:0] rest_last_r;
  logic   [NUM_PORTS-1:0][   QLINES_W-1:0] queued_r;
  logic   [NUM_PORTS-1:0][   QLINES_W-1:0] queued_less_r;
  logic   [    NODES-1:0][     NODE_W-1:0] next_r;

  // admission, registered as it arrives
  // The outputs are selected by copies of the registered admission, inverted so that synthesis
  // keeps them apart from the copies that the next state reads, which carry a far larger load.
  logic   [NUM_PORTS-1:0]                  adm_valid_r;
  logic   [NUM_PORTS-1:0]                  adm_last_r;
  logic   [NUM_PORTS-1:0]                  head_stays_r;
  logic   [NUM_PORTS-1:0]                  count_stays_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_valid_r   <= '0;
      adm_last_r    <= '0;
      head_stays_r  <= '1;
      count_stays_r <= '1;
    end else begin
      adm_valid_r   <= i_adm_valid;
      adm_last_r    <= i_adm_last;
      head_stays_r  <= ~i_adm_last;
      count_stays_r <= ~i_adm_valid;
    end
  end

  // state of this cycle
  // The registers take an admission a cycle late, so this cycle's head, admitted count and queued
  // lines are read through the registered admission. A new piece that found the front full waits
  // in the spare slot. It is the third front piece if the head left in the cycle the piece came,
  // and the first piece of the list otherwise.
  logic   [NUM_PORTS-1:0][   FRONT-1:0] front_valid;
  piece_t [NUM_PORTS-1:0][   FRONT-1:0] front;
  logic   [NUM_PORTS-1:0][ LINES_W-1:0] admitted;
  logic   [NUM_PORTS-1:0]               spare_listed;
  logic   [NUM_PORTS-1:0]               rest_valid;
  logic   [NUM_PORTS-1:0][  NODE_W-1:0] rest_first;
  logic   [NUM_PORTS-1:0][  NODE_W-1:0] rest_last;
  logic   [NUM_PORTS-1:0][QLINES_W-1:0] queued;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < FRONT; i++) begin
        front_valid[p][i] = adm_last_r[p] ? front_valid_r[p][i+1] : front_valid_r[p][i];
        front[p][i]       = adm_last_r[p] ? front_r[p][i+1] : front_r[p][i];
      end
      admitted[p]     = adm_last_r[p] ? '0 : admitted_r[p] + LINES_W'(adm_valid_r[p]);
      queued[p]       = adm_valid_r[p] ? queued_less_r[p] : queued_r[p];
      spare_listed[p] = front_valid_r[p][FRONT] && !adm_last_r[p];
      rest_valid[p]   = rest_valid_r[p] || spare_listed[p];
      rest_first[p]   = spare_listed[p] ? spare_node_r[p] : rest_first_r[p];
      rest_last[p]    = rest_valid_r[p] ? rest_last_r[p] : spare_node_r[p];
    end
  end

  // refill read in flight, one per cycle for all ports
  logic                    fetch_valid_r;
  logic   [PORT_IDX_W-1:0] fetch_port_r;
  logic   [    NODE_W-1:0] fetch_node_r;
  entry_t                  fetch_entry;
  piece_t                  fetch_piece;

  assign fetch_piece = piece_of(
      fetch_entry, fetch_node_r[NODE_W-1], fetch_node_r[TAG_W:1], fetch_node_r[0]
  );

  // refill from the list behind the front registers
  logic [ NUM_PORTS-1:0] refill_request;
  logic [ NUM_PORTS-1:0] refill_grant;
  logic [PORT_IDX_W-1:0] refill_port;
  logic                  refill;
  logic [    NODE_W-1:0] refill_node;
  logic [    NODE_W-1:0] refill_next;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int held;
      held = 32'(fetch_valid_r && (fetch_port_r == PORT_IDX_W'(p)));
      for (int i = 0; i < FRONT; i++) held += 32'(front_valid[p][i]);
      refill_request[p] = rest_valid[p] && !i_stop && (held < FRONT);
    end
  end

  clm_rr_arb #(
      .N(NUM_PORTS)
  ) u_refill_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (refill_request),
      .i_update   (1'b1),
      .o_grant    (refill_grant),
      .o_grant_idx(refill_port),
      .o_valid    (refill)
  );

  assign refill_node = rest_first[refill_port];
  assign refill_next = next_r[refill_node];

  clm_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(REQS)
  ) u_entries (
      .i_clk    (i_clk),
      .i_wr_en  (i_new_valid && !i_stop),
      .i_wr_addr({i_new_write, i_new_tag}),
      .i_wr_data(new_entry),
      .i_rd_en  (refill),
      .i_rd_addr(refill_node[NODE_W-1:1]),
      .o_rd_data(fetch_entry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else begin
      fetch_valid_r <= refill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (refill) begin
      fetch_port_r <= refill_port;
      fetch_node_r <= refill_node;
    end
  end

  // next state of each port
  logic   [NUM_PORTS-1:0][FRONT_SLOTS-1:0] front_valid_nxt;
  piece_t [NUM_PORTS-1:0][FRONT_SLOTS-1:0] front_nxt;
  logic   [NUM_PORTS-1:0][     NODE_W-1:0] spare_node_nxt;
  logic   [NUM_PORTS-1:0][    LINES_W-1:0] admitted_nxt;
  logic   [NUM_PORTS-1:0]                  rest_valid_nxt;
  logic   [NUM_PORTS-1:0][     NODE_W-1:0] rest_first_nxt;
  logic   [NUM_PORTS-1:0][     NODE_W-1:0] rest_last_nxt;
  logic   [NUM_PORTS-1:0][   QLINES_W-1:0] queued_nxt;
  logic   [NUM_PORTS-1:0][   QLINES_W-1:0] queued_less_nxt;
  logic   [NUM_PORTS-1:0]                  bypass;
  logic   [NUM_PORTS-1:0]                  spare;
  logic   [NUM_PORTS-1:0][FRONT_CNT_W-1:0] front_count;
  logic   [NUM_PORTS-1:0]                  link_write0;
  logic   [NUM_PORTS-1:0][     NODE_W-1:0] link_addr0;
  logic   [NUM_PORTS-1:0][     NODE_W-1:0] link_data0;
  logic   [NUM_PORTS-1:0]                  link_write1;
  logic   [NUM_PORTS-1:0][     NODE_W-1:0] link_addr1;
  logic   [NUM_PORTS-1:0][     NODE_W-1:0] link_data1;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic                   arrive;
      logic                   keep;
      logic                   append_new;
      logic                   append_late;
      logic                   taking;
      logic                   rest_left;
      logic [     NODE_W-1:0] new_node;
      logic [     NODE_W-1:0] late_node;
      logic [FRONT_CNT_W-1:0] count;

      keep = 1'b0;
      arrive = fetch_valid_r && (fetch_port_r == PORT_IDX_W'(p)) && !i_stop;
      new_node = node_of(i_new_write, i_new_tag, new_index[p]);
      late_node = node_of(1'b1, i_done_tag, late_index[p]);
      taking = refill_grant[p];
      rest_left = rest_valid[p] && !(taking && (rest_first[p] == rest_last[p]));

      // front registers
      front_nxt[p] = {front_r[p][FRONT], front[p]};
      front_valid_nxt[p] = {1'b0, front_valid[p]};
      count = '0;
      for (int i = 0; i < FRONT; i++) count = count + FRONT_CNT_W'(front_valid[p][i]);
      front_count[p] = count;

      // the refilled piece, then a new one while nothing waits in the list
      if (arrive) begin
        front_nxt[p][count]       = fetch_piece;
        front_valid_nxt[p][count] = 1'b1;
        count                     = count + 1'b1;
      end
      bypass[p] = new_to[p] && !rest_valid[p];
      spare[p]  = bypass[p] && (32'(count) == FRONT);
      if (bypass[p]) begin
        front_nxt[p][count]       = new_piece[p];
        front_valid_nxt[p][count] = 1'b1;
      end
      spare_node_nxt[p] = spare[p] ? new_node : spare_node_r[p];

      // list behind the front registers
      append_new        = new_to[p] && !bypass[p];
      append_late       = late_to[p];
      rest_first_nxt[p] = taking ? refill_next : rest_first[p];
      rest_last_nxt[p]  = rest_last[p];
      rest_valid_nxt[p] = rest_left || append_new || append_late;
      if (!rest_left) rest_first_nxt[p] = append_new ? new_node : late_node;
      if (append_late) begin
        rest_last_nxt[p] = late_node;
      end else if (append_new) begin
        rest_last_nxt[p] = new_node;
      end
      link_write0[p] = rest_left && (append_new || append_late);
      link_addr0[p] = rest_last[p];
      link_data0[p] = append_new ? new_node : late_node;
      link_write1[p] = (append_new || spare[p]) && append_late;
      link_addr1[p] = new_node;
      link_data1[p] = late_node;

      // admission count of the head
      admitted_nxt[p] = admitted[p];

      queued_nxt[p] = queued[p] +
          (new_to[p] ? QLINES_W'(new_piece[p].lines) : '0) +
          (late_to[p] ? QLINES_W'(late_lines[p]) : '0);

      // a stop drops everything but a head in admission
      // A kept head has admitted lines, so no last line moved it and it is still in front_r[p][0].
      if (i_stop) begin
        keep = front_valid[p][0] && (admitted[p] != '0);
        front_valid_nxt[p] = '0;
        front_valid_nxt[p][0] = keep;
        front_nxt[p][0] = front[p][0];
        rest_valid_nxt[p] = 1'b0;
        queued_nxt[p] = keep ? (QLINES_W'(front_r[p][0].lines) - QLINES_W'(admitted_nxt[p])) : '0;
      end

      queued_less_nxt[p] = queued_nxt[p] - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_valid_r <= '0;
      admitted_r    <= '0;
      rest_valid_r  <= '0;
      rest_first_r  <= '0;
      rest_last_r   <= '0;
      queued_r      <= '0;
      queued_less_r <= '1;
    end else begin
      front_valid_r <= front_valid_nxt;
      admitted_r    <= admitted_nxt;
      rest_valid_r  <= rest_valid_nxt;
      rest_first_r  <= rest_first_nxt;
      rest_last_r   <= rest_last_nxt;
      queued_r      <= queued_nxt;
      queued_less_r <= queued_less_nxt;
    end
  end

  // pieces and links hold no control state
  always_ff @(posedge i_clk) begin
    front_r      <= front_nxt;
    spare_node_r <= spare_node_nxt;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (link_write0[p]) next_r[link_addr0[p]] <= link_data0[p];
      if (link_write1[p]) next_r[link_addr1[p]] <= link_data1[p];
    end
  end

  // outputs
  always_comb begin
    o_partial_busy = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_head_valid[p]   = head_stays_r[p] ? front_valid_r[p][0] : front_valid_r[p][1];
      o_head[p]         = head_stays_r[p] ? front_r[p][0] : front_r[p][1];
      o_queued_lines[p] = count_stays_r[p] ? queued_r[p] : queued_less_r[p];
      if (front_valid_r[p][0] && !adm_last_r[p] && (adm_valid_r[p] || (admitted_r[p] != '0))) begin
        o_partial_busy[front_r[p][0].epoch] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_split_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_new_valid && i_new_split |-> (i_new_port0 != i_new_port1))
  else $error("clm_host_lists: split request with both pieces on one port");

  a_ports_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_new_valid |-> ((32'(i_new_port0) < NUM_PORTS) &&
                       (!i_new_split || (32'(i_new_port1) < NUM_PORTS))))
  else $error("clm_host_lists: piece for a port the build does not have");

  a_new_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_new_valid |-> ((i_new_lines0 != '0) && (!i_new_split || (i_new_lines1 != '0))));

  a_wait_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_wait |-> !wait_r[i_new_tag])
  else $error("clm_host_lists: write waits twice for its data");

  a_new_not_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      i_new_valid && i_new_write |-> !wait_r[i_new_tag])
  else $error("clm_host_lists: write tag taken again while it waits for its data");

  a_wait_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_wait |-> i_new_write);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    a_adm_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_valid[p] |-> front_valid[p][0])
    else $error("clm_host_lists: admission without a head");

    a_adm_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_adm_valid[p] |-> (i_adm_last[p] == ((admitted[p] + 1'b1) == front[p][0].lines)))
    else $error("clm_host_lists: last admission does not match the head's line count");

    a_last_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_last[p] |-> i_adm_valid[p]);

    // the queued count less one is right only if a stopped host starts no piece
    a_stop_no_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_stop && i_adm_valid[p] |-> (admitted[p] != '0))
    else $error("clm_host_lists: piece started while stopped");

    a_head_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_adm_valid[p] && !i_adm_last[p]) |=> (o_head_valid[p] && $stable(
        o_head[p]
    )))
    else $error("clm_host_lists: head changed during its admission");

    for (genvar i = 1; i < FRONT_SLOTS; i++) begin : g_packed
      a_front_packed :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !front_valid_r[p][i] || front_valid_r[p][i-1]);
    end

    a_spare_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        front_valid_r[p][FRONT] |-> (!rest_valid_r[p] || (rest_first_r[p] == rest_last_r[p])))
    else $error("clm_host_lists: more than one piece behind a spare piece");

    a_front_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(fetch_valid_r && (fetch_port_r == PORT_IDX_W'(p)) && !i_stop && (32'(front_count[p]) == FRONT)))
    else $error("clm_host_lists: refilled piece finds the front registers full");

    a_select_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (head_stays_r[p] != adm_last_r[p]) && (count_stays_r[p] != adm_valid_r[p]));

    a_queued_less :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_less_r[p] == queued_r[p] - 1'b1);

    a_queued_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_valid[p] |-> (queued[p] != '0))
    else $error("clm_host_lists: admission with no queued line");

    a_empty_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (queued[p] == '0) |-> (!front_valid[p][0] && !rest_valid[p]));
  end
`endif

endmodule
