module clm_mgmt_log
  import clm_pkg::*;
  import clm_mgmt_pkg::*;
#(
    parameter int SOURCES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // event sources
    input logic     [SOURCES-1:0] i_evt_valid,
    input log_evt_t [SOURCES-1:0] i_evt,

    // head of the log, valid the cycle after a pop
    input  logic                       i_pop,
    output log_entry_t                 o_head,
    output logic       [LOG_CNT_W-1:0] o_count,

    // lost events
    output logic [LOST_W-1:0] o_lost,
    output logic              o_lost_event
);

  localparam int PAIRS = SOURCES * (SOURCES - 1) / 2;
  localparam int LOST_INC_W = $clog2(SOURCES + 1);

  // position of the pair (first, second), first < second, in the age vector
  function automatic int pair(input int first, input int second);
    return first * SOURCES - (first * (first + 1)) / 2 + (second - first - 1);
  endfunction

  function automatic logic [LOST_INC_W-1:0] popcount(input logic [SOURCES-1:0] bits);
    logic [LOST_INC_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < SOURCES; i++) sum = sum + LOST_INC_W'(bits[i]);
    return sum;
  endfunction

  logic       [      TS_W-1:0] stamp_r;

  logic       [   SOURCES-1:0] held_r;
  log_entry_t [   SOURCES-1:0] hold_r;
  logic       [     PAIRS-1:0] before_r;

  logic       [   SOURCES-1:0] take;
  logic       [   SOURCES-1:0] capture;
  logic       [   SOURCES-1:0] overrun;
  logic                        taken;
  log_entry_t                  taken_entry;
  logic                        full;
  logic                        write;

  logic       [ LOG_PTR_W-1:0] wr_ptr_r;
  logic       [ LOG_PTR_W-1:0] rd_ptr_r;
  logic       [ LOG_CNT_W-1:0] count_r;
  logic       [ LOG_PTR_W-1:0] used;

  logic       [   SOURCES-1:0] lost_vec_r;
  logic       [LOST_INC_W-1:0] lost_inc_r;
  logic       [      LOST_W:0] lost_sum;
  logic       [    LOST_W-1:0] lost_r;

  // timestamp
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_r <= '0;
    end else begin
      stamp_r <= stamp_r + 1'b1;
    end
  end

  // oldest held event, ties by lower source index; held events wait while the log is full
  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      take[i] = held_r[i] && !full;
      for (int j = 0; j < SOURCES; j++) begin
        if (j < i) begin
          if (held_r[j] && before_r[pair(j, i)]) take[i] = 1'b0;
        end else if (j > i) begin
          if (held_r[j] && !before_r[pair(i, j)]) take[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    taken_entry = '0;
    for (int i = 0; i < SOURCES; i++) begin
      taken_entry = taken_entry | ({LOG_ENTRY_W{take[i]}} & hold_r[i]);
    end
  end

  assign taken = |take;
  assign full = (count_r == LOG_CNT_W'(LOG_DEPTH));
  assign write = taken;

  // a holding register emptied in this cycle takes a new event at once
  assign capture = i_evt_valid & (~held_r | take);
  assign overrun = i_evt_valid & held_r & ~take;

  // holding registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= capture | (held_r & ~take);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SOURCES; i++) begin
      if (capture[i]) hold_r[i] <= {i_evt[i], stamp_r};
    end
  end

  // age matrix, upper triangle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      before_r <= '0;
    end else begin
      for (int i = 0; i < SOURCES; i++) begin
        for (int j = i + 1; j < SOURCES; j++) begin
          if (capture[j]) begin
            before_r[pair(i, j)] <= 1'b1;
          end else if (capture[i]) begin
            before_r[pair(i, j)] <= 1'b0;
          end
        end
      end
    end
  end

  // log storage
  clm_ram_1r1w #(
      .WIDTH(LOG_ENTRY_W),
      .DEPTH(LOG_DEPTH)
  ) u_log_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(taken_entry),
      .i_rd_en  (i_pop),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(o_head)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (write) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (i_pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      count_r <= count_r + LOG_CNT_W'(write) - LOG_CNT_W'(i_pop);
    end
  end

  assign o_count = count_r;
  assign used    = wr_ptr_r - rd_ptr_r;

  // lost count, one stage to collect, one to count, one to add
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_vec_r <= '0;
      lost_inc_r <= '0;
      lost_r     <= '0;
    end else begin
      lost_vec_r <= overrun;
      lost_inc_r <= popcount(lost_vec_r);
      lost_r     <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
    end
  end

  assign lost_sum     = {1'b0, lost_r} + (LOST_W + 1)'(lost_inc_r);
  assign o_lost       = lost_r;
  assign o_lost_event = |lost_vec_r;

`ifndef SYNTHESIS
  a_take_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take));
  a_take_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_r != '0) && !full |-> taken);
  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (count_r != '0));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= LOG_CNT_W'(LOG_DEPTH));
  a_count_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r == LOG_CNT_W'(used)) || (count_r == LOG_CNT_W'(LOG_DEPTH)));
`endif

endmodule
