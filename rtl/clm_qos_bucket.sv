module clm_qos_bucket
  import clm_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [  CAP_W-1:0] i_cap,
    input  logic               i_charge_valid,
    input  logic [LINES_W-1:0] i_charge_lines,
    output logic               o_neg
);

  localparam int LINE_UNITS_LOG = 8;
  localparam int BUCKET_W = 16;
  localparam int SUM_W = BUCKET_W + 2;

  typedef logic signed [BUCKET_W-1:0] bucket_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam bucket_t BUCKET_FULL = bucket_t'(32 << LINE_UNITS_LOG);

  bucket_t             bucket_r;
  bucket_t             bucket_nxt;
  logic    [CAP_W-1:0] cap_r;
  sum_t                headroom_r;
  // the top bits are only set when the bucket is full and the sum is unused
  /* verilator lint_off UNUSEDSIGNAL */
  sum_t                refill_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  bucket_t             charge;
  logic                full;
  logic                floor_reached;

  // a charge below the floor is dropped so that the bucket cannot wrap
  assign floor_reached = bucket_r[BUCKET_W-1] && !bucket_r[BUCKET_W-2];

  assign charge = (i_charge_valid && !floor_reached)
      ? bucket_t'({i_charge_lines, LINE_UNITS_LOG'(0)}) : '0;

  // refill up to the cap, then charge
  assign full = (sum_t'(bucket_r) >= headroom_r);
  assign refill_sum = sum_t'(bucket_r) + sum_t'({1'b0, cap_r}) - sum_t'(charge);

  always_comb begin
    if (cap_r == '0) begin
      bucket_nxt = BUCKET_FULL;
    end else if (full) begin
      bucket_nxt = BUCKET_FULL - charge;
    end else begin
      bucket_nxt = refill_sum[BUCKET_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bucket_r   <= BUCKET_FULL;
      cap_r      <= '0;
      headroom_r <= sum_t'(BUCKET_FULL);
    end else begin
      bucket_r   <= bucket_nxt;
      cap_r      <= i_cap;
      headroom_r <= sum_t'(BUCKET_FULL) - sum_t'({1'b0, i_cap});
    end
  end

  assign o_neg = bucket_r[BUCKET_W-1];

`ifndef SYNTHESIS
  a_bucket_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bucket_r <= BUCKET_FULL);
  a_no_cap_never_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cap_r == '0) |=> !o_neg);
  a_charge_above_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_charge_valid |-> !floor_reached)
  else $error("clm_qos_bucket: charge while the bucket is at its floor");

  // a cap of 0 fills the bucket in one cycle, whatever the debt
  a_no_cap_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cap_r == '0) |=> (bucket_r == BUCKET_FULL));
`endif

endmodule
