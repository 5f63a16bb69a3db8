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
  logic [LINE_AW-1:0] line_next_r;
  logic [COUNT_W-1:0] issue_left_r;
  logic [COUNT_W-1:0] done_left_r;
  logic               valid_r;
  logic               more_r;
  logic               grant_r;
  logic               offer_stays_r;
  logic               finished_r;
  logic               error_r;

  // grant, registered as it arrives
  // The offer is selected by a copy of the registered grant, inverted so that synthesis keeps it
  // apart from the copy that the counters read, which carries a far larger load.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r       <= 1'b0;
      offer_stays_r <= 1'b1;
    end else begin
      grant_r       <= i_zero_grant;
      offer_stays_r <= !i_zero_grant;
    end
  end

  // The line and count registers take a grant one cycle late. The offer is read through the
  // registered grant from the line after and the flag of a further line, both kept ready.
  // End flags come from the counts before the step, so no compare follows the decrement.
  logic [LINE_AW-1:0] line_nxt;
  logic [LINE_AW-1:0] line_next_nxt;
  logic [COUNT_W-1:0] issue_left_nxt;
  logic [COUNT_W-1:0] done_left_nxt;
  logic               valid_nxt;
  logic               more_nxt;
  logic               finished_nxt;
  logic               error_nxt;

  always_comb begin
    line_nxt       = line_r;
    line_next_nxt  = line_next_r;
    issue_left_nxt = issue_left_r;
    done_left_nxt  = done_left_r;
    valid_nxt      = valid_r;
    more_nxt       = more_r;
    finished_nxt   = finished_r;
    error_nxt      = error_r;
    if (i_start) begin
      line_nxt       = i_first_line;
      line_next_nxt  = i_first_line + 1'b1;
      issue_left_nxt = i_count;
      done_left_nxt  = i_count;
      valid_nxt      = (i_count != '0);
      more_nxt       = (i_count > COUNT_W'(1));
      finished_nxt   = (i_count == '0);
      error_nxt      = 1'b0;
    end else begin
      if (grant_r) begin
        line_nxt       = line_next_r;
        line_next_nxt  = line_next_r + 1'b1;
        issue_left_nxt = issue_left_r - 1'b1;
        valid_nxt      = more_r;
        more_nxt       = (issue_left_r > COUNT_W'(2));
      end
      if (i_zero_done) begin
        done_left_nxt = done_left_r - 1'b1;
        finished_nxt  = (done_left_r == COUNT_W'(1));
        error_nxt     = error_r || i_zero_error;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r       <= '0;
      line_next_r  <= LINE_AW'(1);
      issue_left_r <= '0;
      done_left_r  <= '0;
      valid_r      <= 1'b0;
      more_r       <= 1'b0;
      finished_r   <= 1'b1;
      error_r      <= 1'b0;
    end else begin
      line_r       <= line_nxt;
      line_next_r  <= line_next_nxt;
      issue_left_r <= issue_left_nxt;
      done_left_r  <= done_left_nxt;
      valid_r      <= valid_nxt;
      more_r       <= more_nxt;
      finished_r   <= finished_nxt;
      error_r      <= error_nxt;
    end
  end

  assign o_zero_valid = offer_stays_r ? valid_r : more_r;
  assign o_zero_line  = offer_stays_r ? line_r : line_next_r;
  assign o_finished   = finished_r;
  assign o_error      = error_r;

`ifndef SYNTHESIS
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zero_grant |-> o_zero_valid)
  else $error("clm_maint_walker: grant without a line");
  a_grant_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_r |-> valid_r && !i_start)
  else $error("clm_maint_walker: registered grant without a line");
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_zero_done |-> (done_left_r > issue_left_r - COUNT_W'(grant_r)))
  else $error("clm_maint_walker: completion without an issued line");
  a_no_start_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> finished_r)
  else $error("clm_maint_walker: new pass while lines are in flight");
  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == (issue_left_r != '0));
  a_more_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) more_r == (issue_left_r > COUNT_W'(1)));
  a_select_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_stays_r != grant_r);
  a_line_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_next_r == line_r + 1'b1);
  a_finished_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finished_r == (done_left_r == '0));
`endif

endmodule
