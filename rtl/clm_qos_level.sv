module clm_qos_level
  import clm_pkg::*;
#(
    parameter int NUM_HOSTS = 16
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  level_cfg_t                               i_levels,
    input  logic       [TRK_CNT_W-1:0]               i_trk_free,
    input  logic       [NUM_HOSTS-1:0][QLINES_W-1:0] i_queued_lines,
    output logic       [  LEVEL_W-1:0]               o_level
);

  localparam int GROUP = 4;
  localparam int GROUPS = (NUM_HOSTS + GROUP - 1) / GROUP;
  localparam int GROUP_W = QLINES_W + 2;
  localparam int SUM_W = QLINES_W + $clog2(GROUPS * GROUP) + 1;

  logic [   GROUPS-1:0][GROUP_W-1:0] group_sum;
  logic [   GROUPS-1:0][GROUP_W-1:0] group_sum_r;
  logic [TRK_CNT_W-1:0]              in_use;
  logic [TRK_CNT_W-1:0]              in_use_r;
  logic [    SUM_W-1:0]              total;
  logic [    SUM_W-1:0]              total_r;
  logic [          2:0]              above;

  // group sums and trackers in use
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    always_comb begin
      group_sum[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        if (g * GROUP + i < NUM_HOSTS) begin
          group_sum[g] = group_sum[g] + GROUP_W'(i_queued_lines[g*GROUP+i]);
        end
      end
    end
  end

  assign in_use = TRK_CNT_W'(TRK_ENTRIES) - i_trk_free;

  // port total
  always_comb begin
    total = SUM_W'(in_use_r);
    for (int g = 0; g < GROUPS; g++) begin
      total = total + SUM_W'(group_sum_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_sum_r <= '0;
      in_use_r    <= '0;
      total_r     <= '0;
    end else begin
      group_sum_r <= group_sum;
      in_use_r    <= in_use;
      total_r     <= total;
    end
  end

  // thresholds met
  assign above[0] = (total_r >= SUM_W'(i_levels.level1));
  assign above[1] = (total_r >= SUM_W'(i_levels.level2));
  assign above[2] = (total_r >= SUM_W'(i_levels.level3));
  assign o_level  = LEVEL_W'(above[0]) + LEVEL_W'(above[1]) + LEVEL_W'(above[2]);

`ifndef SYNTHESIS
  a_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trk_free <= TRK_CNT_W'(TRK_ENTRIES));
`endif

endmodule
