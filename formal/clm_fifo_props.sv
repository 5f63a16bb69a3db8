module clm_fifo_props #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 4,
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,
    input logic             i_mark
);

  logic             full;
  logic [WIDTH-1:0] data;
  logic             empty;
  logic [CNT_W-1:0] count;

  clm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .o_full (full),
      .i_pop  (i_pop),
      .o_data (data),
      .o_empty(empty),
      .o_count(count)
  );

  // reference count
  logic             push_ok;
  logic             pop_ok;
  logic [CNT_W-1:0] model_count_r;

  assign push_ok = i_push && (model_count_r != CNT_W'(DEPTH));
  assign pop_ok  = i_pop && (model_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
    end else begin
      model_count_r <= model_count_r + CNT_W'(push_ok) - CNT_W'(pop_ok);
    end
  end

  // two marked words, the second pushed after the first, each with the words ahead of it
  logic             first_in_r;
  logic [CNT_W-1:0] first_ahead_r;
  logic [WIDTH-1:0] first_data_r;
  logic             second_in_r;
  logic [CNT_W-1:0] second_ahead_r;
  logic [WIDTH-1:0] second_data_r;
  logic             first_take;
  logic             second_take;
  logic [CNT_W-1:0] ahead_at_push;

  assign ahead_at_push = model_count_r - CNT_W'(pop_ok);
  assign first_take = push_ok && i_mark && !first_in_r && !second_in_r;
  assign second_take = push_ok && i_mark && first_in_r && !second_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_in_r  <= 1'b0;
      second_in_r <= 1'b0;
    end else begin
      if (first_take) begin
        first_in_r <= 1'b1;
      end else if (pop_ok && first_in_r && (first_ahead_r == '0)) begin
        first_in_r <= 1'b0;
      end
      if (second_take) begin
        second_in_r <= 1'b1;
      end else if (pop_ok && second_in_r && (second_ahead_r == '0)) begin
        second_in_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_take) begin
      first_ahead_r <= ahead_at_push;
      first_data_r  <= i_data;
    end else if (pop_ok && (first_ahead_r != '0)) begin
      first_ahead_r <= first_ahead_r - 1'b1;
    end
    if (second_take) begin
      second_ahead_r <= ahead_at_push;
      second_data_r  <= i_data;
    end else if (pop_ok && (second_ahead_r != '0)) begin
      second_ahead_r <= second_ahead_r - 1'b1;
    end
  end

  // storage seen from outside, for the induction lemmas
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] wr_ptr;
  logic [CNT_W-1:0] dut_count;
  logic [PTR_W-1:0] first_slot;
  logic [PTR_W-1:0] second_slot;
  logic [WIDTH-1:0] first_word;
  logic [WIDTH-1:0] second_word;
  logic [PTR_W-1:0] wr_expect;

  function automatic logic [PTR_W-1:0] slot_after(input logic [PTR_W-1:0] ptr,
                                                  input logic [CNT_W-1:0] steps);
    logic [CNT_W:0] sum;
    sum = (CNT_W + 1)'(ptr) + (CNT_W + 1)'(steps);
    if (sum >= (CNT_W + 1)'(DEPTH)) sum = sum - (CNT_W + 1)'(DEPTH);
    return PTR_W'(sum);
  endfunction

  assign rd_ptr      = u_dut.rd_ptr_r;
  assign wr_ptr      = u_dut.wr_ptr_r;
  assign dut_count   = u_dut.count_r;
  assign wr_expect   = slot_after(rd_ptr, model_count_r);
  assign first_slot  = slot_after(rd_ptr, first_ahead_r);
  assign second_slot = slot_after(rd_ptr, second_ahead_r);
  assign first_word  = u_dut.mem_r[first_slot];
  assign second_word = u_dut.mem_r[second_slot];

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  f_start_in_reset :
  assume property (@(posedge i_clk) !first_cycle_r || !i_rst_n);
  f_no_push_full :
  assume property (@(posedge i_clk) !i_rst_n || !i_push || !full);
  f_no_pop_empty :
  assume property (@(posedge i_clk) !i_rst_n || !i_pop || !empty);

  // counts and flags
  f_count :
  assert property (@(posedge i_clk) !i_rst_n || (count == model_count_r));
  f_flags :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((empty == (model_count_r == '0)) && (full == (model_count_r == CNT_W'(DEPTH)))));

  // a marked word leaves in its turn with its data
  f_first_out :
  assert property (@(posedge i_clk) !i_rst_n || !first_in_r || (first_ahead_r != '0) ||
                   (!empty && (data == first_data_r)));
  f_second_out :
  assert property (@(posedge i_clk) !i_rst_n || !second_in_r || (second_ahead_r != '0) ||
                   (!empty && (data == second_data_r)));

  // induction lemmas
  f_lemma_pointers :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((dut_count == model_count_r) && (wr_ptr == wr_expect) &&
                    (32'(rd_ptr) < DEPTH) && (32'(model_count_r) <= DEPTH)));
  f_lemma_first :
  assert property (@(posedge i_clk) !i_rst_n || !first_in_r ||
                   ((first_ahead_r < model_count_r) && (first_word == first_data_r)));
  f_lemma_second :
  assert property (@(posedge i_clk) !i_rst_n || !second_in_r ||
                   ((second_ahead_r < model_count_r) && (second_word == second_data_r) &&
                    (!first_in_r || (second_ahead_r > first_ahead_r))));
`else
  m_no_push_full :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !full);
  m_no_pop_empty :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !empty);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count == model_count_r);
  a_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (empty == (model_count_r == '0)) && (full == (model_count_r == CNT_W'(DEPTH))));
  a_first_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   first_in_r && (first_ahead_r == '0) |-> !empty && (data == first_data_r));
  a_second_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   second_in_r && (second_ahead_r == '0) |-> !empty && (data == second_data_r));
  a_lemma_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (dut_count == model_count_r) && (wr_ptr == wr_expect) && (32'(rd_ptr) < DEPTH) &&
                   (32'(model_count_r) <= DEPTH));
  a_lemma_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   first_in_r |-> (first_ahead_r < model_count_r) && (first_word == first_data_r));
  a_lemma_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   second_in_r |-> (second_ahead_r < model_count_r) && (second_word == second_data_r) &&
                   (!first_in_r || (second_ahead_r > first_ahead_r)));
`endif

endmodule
