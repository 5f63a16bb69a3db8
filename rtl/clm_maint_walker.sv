module clm_maint_walker
  import clm_pkg::*;
#(
    localparam int COUNT_W = EXT_LINE_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // pass setup
    input  logic               i_start,
    input  logic [LINE_AW-1:0] i_first_line,
    input  logic [COUNT_W-1:0] i_count,
    output logic               o_finished,
    output logic               o_error,

    // zero-fill lines
    output logic               o_zero_valid,
    output logic [LINE_AW-1:0] o_zero_line,
    input  logic               i_zero_grant,
    input  logic               i_zero_done,
    input  logic               i_zero_error
);

  logic [LINE_AW-1:0] line_r;
  logic [COUNT_W-1:0] issue_left_r;
  logic [COUNT_W-1:0] done_left_r;
  logic               valid_r;
  logic               finished_r;
  logic               error_r;

  logic               issue;

  assign issue = valid_r && i_zero_grant;

  // end flags from the counts before the step, so no compare follows the decrement
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r       <= '0;
      issue_left_r <= '0;
      done_left_r  <= '0;
      valid_r      <= 1'b0;
      finished_r   <= 1'b1;
      error_r      <= 1'b0;
    end else if (i_start) begin
      line_r       <= i_first_line;
      issue_left_r <= i_count;
      done_left_r  <= i_count;
      valid_r      <= (i_count != '0);
      finished_r   <= (i_count == '0);
      error_r      <= 1'b0;
    end else begin
      if (issue) begin
        line_r       <= line_r + 1'b1;
        issue_left_r <= issue_left_r - 1'b1;
        valid_r      <= (issue_left_r != COUNT_W'(1));
      end
      if (i_zero_done) begin
        done_left_r <= done_left_r - 1'b1;
        finished_r  <= (done_left_r == COUNT_W'(1));
        error_r     <= error_r || i_zero_error;
      end
    end
  end

  assign o_zero_valid = valid_r;
  assign o_zero_line  = line_r;
  assign o_finished   = finished_r;
  assign o_error      = error_r;

`ifndef SYNTHESIS
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zero_grant |-> valid_r)
  else $error("clm_maint_walker: grant without a line");
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_zero_done |-> (done_left_r > issue_left_r))
  else $error("clm_maint_walker: completion without an issued line");
  a_no_start_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> finished_r)
  else $error("clm_maint_walker: new pass while lines are in flight");
  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == (issue_left_r != '0));
  a_finished_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finished_r == (done_left_r == '0));
`endif

endmodule
