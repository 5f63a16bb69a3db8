module clm_mem_port_ret
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // read line received, one cycle after the r handshake
    input logic                 i_fill_valid,
    input logic [TRK_IDX_W-1:0] i_fill_idx,
    input logic [   HOST_W-1:0] i_fill_host,
    input logic                 i_fill_error,
    input logic [   DATA_W-1:0] i_fill_data,

    // tracker entries, the fields read here
    input  ret_entry_t [TRK_ENTRIES-1:0] i_entry,
    output logic                         o_free_valid,
    output logic       [  TRK_IDX_W-1:0] o_free_idx,
    output logic       [     HOST_W-1:0] o_free_host,
    output logic                         o_free_epoch,

    // return allocation
    output logic      [NUM_HOSTS-1:0] o_ret_req,
    output logic      [NUM_HOSTS-1:0] o_ret_single,
    input  logic                      i_ret_gnt_valid,
    input  logic      [   HOST_W-1:0] i_ret_gnt_host,
    input  logic      [NUM_HOSTS-1:0] i_ret_gnt_onehot,
    output logic                      o_ret_valid,
    output logic      [   HOST_W-1:0] o_ret_host,
    output ret_line_t                 o_ret
);

  // ready lines of each host, linked in arrival order, with the line behind each head
  logic [  NUM_HOSTS-1:0]                ready_r;
  logic [  NUM_HOSTS-1:0][TRK_IDX_W-1:0] head_r;
  logic [  NUM_HOSTS-1:0][TRK_IDX_W-1:0] head_next_r;
  logic [  NUM_HOSTS-1:0][TRK_IDX_W-1:0] tail_r;
  logic [TRK_ENTRIES-1:0][TRK_IDX_W-1:0] next_r;

  // fields of every head line, so that the grant only selects among registers
  logic [  NUM_HOSTS-1:0][    TAG_W-1:0] head_tag_r;
  logic [  NUM_HOSTS-1:0][   SLOT_W-1:0] head_slot_r;
  logic [  NUM_HOSTS-1:0][  LEVEL_W-1:0] head_level_r;
  logic [  NUM_HOSTS-1:0]                head_epoch_r;
  logic [  NUM_HOSTS-1:0]                head_error_r;

  logic [  TRK_IDX_W-1:0]                pop_idx;
  logic [  TRK_IDX_W-1:0]                pop_next;
  logic [  TRK_IDX_W-1:0]                pop_after_next;
  logic [      TAG_W-1:0]                pop_tag;
  logic [     SLOT_W-1:0]                pop_slot;
  logic [    LEVEL_W-1:0]                pop_level;

  // read buffer
  logic [     DATA_W-1:0]                buf_rd_data;
  logic [TRK_ENTRIES-1:0]                error_r;

  // output registers
  logic                                  ret_valid_r;
  logic [     HOST_W-1:0]                ret_host_r;
  logic [      TAG_W-1:0]                ret_tag_r;
  logic [     SLOT_W-1:0]                ret_slot_r;
  logic [    LEVEL_W-1:0]                ret_level_r;
  logic                                  ret_error_r;

  // list update
  logic [  NUM_HOSTS-1:0]                push_host;
  logic [  NUM_HOSTS-1:0]                pop_host;
  logic [  NUM_HOSTS-1:0]                last_line;
  logic                                  fill_link;

  // The one-hot grant is used without the valid, because the crossbar resets it and holds it at
  // zero while it makes no grant. The binary host is kept for the frees and the held return host.
  assign pop_host = i_ret_gnt_onehot;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      push_host[h] = i_fill_valid && (i_fill_host == HOST_W'(h));
      last_line[h] = (head_r[h] == tail_r[h]);
    end
  end

  // head line select
  always_comb begin
    pop_idx   = '0;
    pop_next  = '0;
    pop_tag   = '0;
    pop_slot  = '0;
    pop_level = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (pop_host[h]) begin
        pop_idx   = pop_idx | head_r[h];
        pop_next  = pop_next | head_next_r[h];
        pop_tag   = pop_tag | head_tag_r[h];
        pop_slot  = pop_slot | head_slot_r[h];
        pop_level = pop_level | head_level_r[h];
      end
    end
  end

  assign pop_after_next = next_r[pop_next];

  // an empty list has a stale tail, which may by now sit inside another host's list
  assign fill_link = |(push_host & ready_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      ready_r <= (ready_r & ~(pop_host & last_line)) | push_host;
    end
  end

  // List pointers and head fields, meaningful only while the list is not empty, and the line
  // behind the head only while it holds two lines or more. A grant moves the head to its
  // successor's register and reads the tracker entry, error bit and link of that successor.
  always_ff @(posedge i_clk) begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (push_host[h]) tail_r[h] <= i_fill_idx;
      if (pop_host[h] && !last_line[h]) begin
        head_r[h]       <= head_next_r[h];
        head_tag_r[h]   <= i_entry[pop_next].tag;
        head_slot_r[h]  <= i_entry[pop_next].slot;
        head_level_r[h] <= i_entry[pop_next].level;
        head_epoch_r[h] <= i_entry[pop_next].epoch;
        head_error_r[h] <= error_r[pop_next];
      end else if (push_host[h] && (!ready_r[h] || pop_host[h])) begin
        head_r[h]       <= i_fill_idx;
        head_tag_r[h]   <= i_entry[i_fill_idx].tag;
        head_slot_r[h]  <= i_entry[i_fill_idx].slot;
        head_level_r[h] <= i_entry[i_fill_idx].level;
        head_epoch_r[h] <= i_entry[i_fill_idx].epoch;
        head_error_r[h] <= i_fill_error;
      end
      // of two lines, the new head's successor is the line filled now, if any
      if (pop_host[h] && !last_line[h]) begin
        head_next_r[h] <= (head_next_r[h] == tail_r[h]) ? i_fill_idx : pop_after_next;
      end else if (push_host[h] && last_line[h]) begin
        head_next_r[h] <= i_fill_idx;
      end
    end
    if (fill_link) next_r[tail_r[i_fill_host]] <= i_fill_idx;
  end

  assign o_ret_req    = ready_r;
  assign o_ret_single = ready_r & last_line;

  // read buffer, indexed by tracker entry, error bits beside it in flops
  always_ff @(posedge i_clk) begin
    if (i_fill_valid) error_r[i_fill_idx] <= i_fill_error;
  end

  clm_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(TRK_ENTRIES)
  ) u_read_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (i_fill_valid),
      .i_wr_addr(i_fill_idx),
      .i_wr_data(i_fill_data),
      .i_rd_en  (i_ret_gnt_valid),
      .i_rd_addr(pop_idx),
      .o_rd_data(buf_rd_data)
  );

  // return
  assign o_free_valid = i_ret_gnt_valid;
  assign o_free_idx   = pop_idx;

  assign o_free_host  = i_ret_gnt_host;
  assign o_free_epoch = |(pop_host & head_epoch_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= i_ret_gnt_valid;
    end
  end

  // the entry is freed at the grant, so its fields are kept here
  always_ff @(posedge i_clk) begin
    if (i_ret_gnt_valid) begin
      ret_host_r  <= i_ret_gnt_host;
      ret_tag_r   <= pop_tag;
      ret_slot_r  <= pop_slot;
      ret_level_r <= pop_level;
      ret_error_r <= |(pop_host & head_error_r);
    end
  end

  assign o_ret_valid = ret_valid_r;
  assign o_ret_host  = ret_host_r;
  assign o_ret.tag   = ret_tag_r;
  assign o_ret.slot  = ret_slot_r;
  assign o_ret.error = ret_error_r;
  assign o_ret.level = ret_level_r;
  assign o_ret.data  = buf_rd_data;

`ifndef SYNTHESIS
  a_grant_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ret_gnt_valid |-> (32'(i_ret_gnt_host) < NUM_HOSTS) &&
                   ((pop_host & ready_r) != '0))
  else $error("clm_mem_port_ret: grant for a host with no ready line");
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_grant_check
    a_grant_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_ret_gnt_onehot[h] == (i_ret_gnt_valid && (i_ret_gnt_host == HOST_W'(h))))
    else $error("clm_mem_port_ret: one-hot grant differs from the binary grant at host %0d", h);
  end
  a_fill_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_fill_valid |-> (32'(i_fill_host) < NUM_HOSTS) &&
                   (i_fill_host == i_entry[i_fill_idx].host))
  else $error("clm_mem_port_ret: filled line's host differs from its entry");
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_check
    a_head_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ready_r[h] && !last_line[h] |-> head_next_r[h] == next_r[head_r[h]])
    else $error("clm_mem_port_ret: head successor of host %0d differs from the list", h);
    a_head_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ready_r[h] |-> (head_tag_r[h] == i_entry[head_r[h]].tag) &&
                     (head_slot_r[h] == i_entry[head_r[h]].slot) &&
                     (head_level_r[h] == i_entry[head_r[h]].level) &&
                     (head_epoch_r[h] == i_entry[head_r[h]].epoch) &&
                     (head_error_r[h] == error_r[head_r[h]]))
    else $error("clm_mem_port_ret: head fields of host %0d differ from its entry", h);
  end

  // the popped entry's kind is checked in clm_mem_port, which has the whole entry
  a_pop_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ret_gnt_valid |-> (i_ret_gnt_host == i_entry[pop_idx].host));
`endif

endmodule
