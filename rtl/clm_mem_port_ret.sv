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
    input  logic                      i_ret_gnt_valid,
    input  logic      [   HOST_W-1:0] i_ret_gnt_host,
    output logic                      o_ret_valid,
    output logic      [   HOST_W-1:0] o_ret_host,
    output ret_line_t                 o_ret
);

  // ready lines of each host, linked in arrival order
  logic [  NUM_HOSTS-1:0]                ready_r;
  logic [  NUM_HOSTS-1:0][TRK_IDX_W-1:0] head_r;
  logic [  NUM_HOSTS-1:0][TRK_IDX_W-1:0] tail_r;
  logic [TRK_ENTRIES-1:0][TRK_IDX_W-1:0] next_r;

  logic [     HOST_W-1:0]                fill_host;
  logic [  TRK_IDX_W-1:0]                pop_idx;
  logic [  TRK_IDX_W-1:0]                pop_next;
  logic [  NUM_HOSTS-1:0]                head_epoch;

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

  assign fill_host = i_entry[i_fill_idx].host;
  assign pop_idx   = head_r[i_ret_gnt_host];
  assign pop_next  = next_r[pop_idx];

  // list update
  logic [NUM_HOSTS-1:0] push_host;
  logic [NUM_HOSTS-1:0] pop_host;
  logic [NUM_HOSTS-1:0] last_line;
  logic                 fill_link;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      push_host[h] = i_fill_valid && (fill_host == HOST_W'(h));
      pop_host[h]  = i_ret_gnt_valid && (i_ret_gnt_host == HOST_W'(h));
      last_line[h] = (head_r[h] == tail_r[h]);
    end
  end

  // an empty list has a stale tail, which may by now sit inside another host's list
  assign fill_link = |(push_host & ready_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      ready_r <= (ready_r & ~(pop_host & last_line)) | push_host;
    end
  end

  // list pointers, meaningful only while the list is not empty
  always_ff @(posedge i_clk) begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (push_host[h]) tail_r[h] <= i_fill_idx;
      if (pop_host[h] && !last_line[h]) begin
        head_r[h] <= pop_next;
      end else if (push_host[h] && (!ready_r[h] || pop_host[h])) begin
        head_r[h] <= i_fill_idx;
      end
    end
    if (fill_link) next_r[tail_r[fill_host]] <= i_fill_idx;
  end

  assign o_ret_req = ready_r;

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

  // epoch of every list head, read ahead of the grant for the tracker's counts
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) head_epoch[h] = i_entry[head_r[h]].epoch;
  end

  assign o_free_host  = i_ret_gnt_host;
  assign o_free_epoch = |(pop_host & head_epoch);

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
      ret_tag_r   <= i_entry[pop_idx].tag;
      ret_slot_r  <= i_entry[pop_idx].slot;
      ret_level_r <= i_entry[pop_idx].level;
      ret_error_r <= error_r[pop_idx];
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
  a_fill_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_fill_valid |-> (32'(fill_host) < NUM_HOSTS));
  // the popped entry's kind is checked in clm_mem_port, which has the whole entry
  a_pop_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ret_gnt_valid |-> (i_ret_gnt_host == i_entry[pop_idx].host));
`endif

endmodule
