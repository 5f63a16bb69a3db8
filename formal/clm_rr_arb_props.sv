module clm_rr_arb_props #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1,
    localparam int POS_W = $clog2(N + 1)
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_update,

    // watched requester, changed only in reset
    input logic [IDX_W-1:0] i_watch
);

  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             valid;

  clm_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_update   (i_update),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (valid)
  );

  // grant shape
  logic grant_ok;

  always_comb begin
    grant_ok = ((grant & (grant - 1'b1)) == '0) && ((grant & ~i_req) == '0) &&
        (valid == (i_req != '0)) && (valid == (grant != '0)) &&
        (!valid || grant[grant_idx]);
  end

  // grants taken by others while the watched request waits
  logic             watch_req;
  logic             watch_gnt;
  logic [POS_W-1:0] passes_r;

  assign watch_req = i_req[i_watch];
  assign watch_gnt = grant[i_watch];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passes_r <= '0;
    end else if (!watch_req || (watch_gnt && i_update)) begin
      passes_r <= '0;
    end else if (i_update && valid && (passes_r != POS_W'(N))) begin
      passes_r <= passes_r + 1'b1;
    end
  end

  // positions from the round-robin pointer to the watched requester
  logic [    N-1:0] mask;
  logic [POS_W-1:0] pointer;
  logic [POS_W-1:0] distance;
  logic             mask_ok;
  logic             lemma_distance;

  assign mask = u_dut.mask_r;
  assign mask_ok = ((mask << 1) & ~mask) == '0;

  always_comb begin
    pointer = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (mask[i]) pointer = POS_W'(i);
    end
    if (mask == '0) pointer = '0;
    distance = (POS_W'(i_watch) >= pointer) ? POS_W'(i_watch) - pointer :
        POS_W'(i_watch) + POS_W'(N) - pointer;
    lemma_distance = mask_ok && (!watch_req || (32'(passes_r) + 32'(distance) <= N - 1));
  end

  // inputs as last seen
  logic [IDX_W-1:0] watch_r;

  always_ff @(posedge i_clk) watch_r <= i_watch;

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  f_start_in_reset :
  assume property (@(posedge i_clk) !first_cycle_r || !i_rst_n);
  f_watch_stable :
  assume property (@(posedge i_clk) first_cycle_r || !i_rst_n || (i_watch == watch_r));
  f_watch_range :
  assume property (@(posedge i_clk) 32'(i_watch) < N);

  f_grant :
  assert property (@(posedge i_clk) !i_rst_n || grant_ok);

  // a held request is granted before N - 1 grants have gone to others
  f_fair :
  assert property (@(posedge i_clk) !i_rst_n || (32'(passes_r) <= N - 1));

  // induction lemma
  f_lemma_distance :
  assert property (@(posedge i_clk) !i_rst_n || lemma_distance);
`else
  m_watch_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> $stable(i_watch));

  a_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_ok);
  a_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(passes_r) <= N - 1);
  a_lemma_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_distance);
`endif

endmodule
