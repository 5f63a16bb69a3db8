module clm_host_order
  import clm_pkg::*;
#(
    parameter  int ENTRIES = TAGS,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // new request, in arrival order
    input logic                i_alloc_valid,
    input logic [   IDX_W-1:0] i_alloc_tag,
    input logic [AXI_ID_W-1:0] i_alloc_id,

    // response finished
    input logic             i_release_valid,
    input logic [IDX_W-1:0] i_release_tag,

    output logic [ENTRIES-1:0]               o_active,
    output logic [ENTRIES-1:0]               o_head,
    output logic [ENTRIES-1:0][AXI_ID_W-1:0] o_id
);

  logic [ENTRIES-1:0]               active_r;
  logic [ENTRIES-1:0]               head_r;
  logic [ENTRIES-1:0]               tail_r;
  logic [ENTRIES-1:0]               has_next_r;
  logic [ENTRIES-1:0][   IDX_W-1:0] next_r;
  logic [ENTRIES-1:0][AXI_ID_W-1:0] id_r;

  // youngest request of the same id
  logic [ENTRIES-1:0]               release_mask;
  logic [ENTRIES-1:0]               alloc_mask;
  logic [ENTRIES-1:0]               id_match;
  logic [ENTRIES-1:0]               tail_match;
  logic [ENTRIES-1:0]               link_mask;
  logic                             pred_valid;
  logic [ENTRIES-1:0]               promote;

  always_comb begin
    release_mask = '0;
    if (i_release_valid) release_mask[i_release_tag] = 1'b1;
    alloc_mask = '0;
    if (i_alloc_valid) alloc_mask[i_alloc_tag] = 1'b1;

    for (int t = 0; t < ENTRIES; t++) begin
      id_match[t] = (id_r[t] == i_alloc_id);
    end

    // The release arrives late, so it only gates the tail found without it. A tail
    // released in this cycle leaves the new request at the head.
    tail_match = active_r & tail_r & id_match;
    link_mask = i_alloc_valid ? tail_match : '0;
    pred_valid = (link_mask != '0) && !(i_release_valid && tail_match[i_release_tag]);

    promote = '0;
    if (i_release_valid && has_next_r[i_release_tag]) promote[next_r[i_release_tag]] = 1'b1;
  end

  // chain state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= '0;
      head_r     <= '0;
      tail_r     <= '0;
      has_next_r <= '0;
    end else begin
      active_r <= (active_r & ~release_mask) | alloc_mask;
      head_r <= (head_r & ~release_mask) | promote | (pred_valid ? '0 : alloc_mask);
      tail_r <= (tail_r & ~release_mask & ~link_mask) | alloc_mask;
      has_next_r <= ((has_next_r & ~alloc_mask) | link_mask) & ~release_mask;
    end
  end

  // pointers and ids hold no control state, and a pointer written to a released tail is dropped
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < ENTRIES; t++) begin
      if (link_mask[t]) next_r[t] <= i_alloc_tag;
    end
    if (i_alloc_valid) id_r[i_alloc_tag] <= i_alloc_id;
  end

  assign o_active = active_r;
  assign o_head   = head_r;
  assign o_id     = id_r;

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !active_r[i_alloc_tag])
  else $error("clm_host_order: allocation of an active tag");

  a_release_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> (active_r[i_release_tag] && head_r[i_release_tag]))
  else $error("clm_host_order: release of a tag that does not head its chain");

  a_one_pred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tail_match))
  else $error("clm_host_order: two tails for one id");

  a_head_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_r & ~active_r) == '0);

  a_tail_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tail_r & ~active_r) == '0);
`endif

endmodule
