module clm_mgmt_win
  import clm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_start,
    input logic [EXT_LOG_W-1:0] i_ext_log,

    // windows of one host
    input logic [WINDOWS-1:0]             i_enable,
    input logic [WINDOWS-1:0][UNIT_W-1:0] i_size,
    input logic [WINDOWS-1:0]             i_ways3,
    input logic [WINDOWS-1:0][       2:0] i_ways_log,
    input logic [WINDOWS-1:0][       3:0] i_gran_log,
    input logic [WINDOWS-1:0][       3:0] i_pos,

    output logic               o_busy,
    output logic               o_lbase_valid,
    output logic [  WIN_W-1:0] o_lbase_index,
    output logic [LBASE_W-1:0] o_lbase
);

  // chunks at one position: size << (28 - log2 ways - log2 granule), at most 44 bits
  localparam int QUOT_W = UNIT_W + UNIT_SHIFT - HGRAN_LOG_MIN;
  localparam int DIV_STEP = 4;
  localparam int DIV_CYCLES = QUOT_W / DIV_STEP;
  localparam int STEP_CNT_W = $clog2(DIV_CYCLES);
  localparam int SHIFT_W = 5;

  typedef enum logic [3:0] {
    W_IDLE,
    W_LOAD,
    W_DIVIDE,
    W_EXTRA,
    W_ROUND_ADD,
    W_ROUND_SHIFT,
    W_SCALE,
    W_ACCUMULATE,
    W_NEXT
  } win_state_e;

  win_state_e                  state_r;
  win_state_e                  state_nxt;
  logic       [     WIN_W-1:0] index_r;

  logic       [    QUOT_W-1:0] quot_r;
  logic       [    QUOT_W-1:0] quot_nxt;
  logic       [           1:0] rem_r;
  logic       [           1:0] rem_nxt;
  logic       [STEP_CNT_W-1:0] steps_r;
  logic       [           2:0] ways_log_r;
  logic       [           3:0] pos_r;
  logic       [   SHIFT_W-1:0] round_shift_r;
  logic       [   SHIFT_W-1:0] scale_shift_r;
  logic       [    QUOT_W-1:0] round_mask_r;
  logic       [      QUOT_W:0] sum_r;
  logic       [      QUOT_W:0] count_r;
  logic       [   LBASE_W-1:0] addend_r;
  logic       [   LBASE_W-1:0] acc_r;

  logic       [   SHIFT_W-1:0] size_shift;
  logic       [   SHIFT_W-1:0] round_shift;
  logic       [           3:0] remainder_ways;

  assign size_shift     = SHIFT_W'(UNIT_SHIFT) - SHIFT_W'(i_ways_log[index_r]) -
                          SHIFT_W'(i_gran_log[index_r]);
  assign round_shift = SHIFT_W'(i_ext_log) - SHIFT_W'(i_gran_log[index_r]);
  assign remainder_ways = 4'(rem_r) << ways_log_r;

  // restoring division by three, DIV_STEP quotient bits a cycle
  always_comb begin
    logic [2:0] partial;
    quot_nxt = quot_r;
    rem_nxt  = rem_r;
    for (int k = 0; k < DIV_STEP; k++) begin
      partial  = {rem_nxt, quot_nxt[QUOT_W-1]};
      quot_nxt = {quot_nxt[QUOT_W-2:0], (partial >= 3'd3)};
      rem_nxt  = (partial >= 3'd3) ? 2'(partial - 3'd3) : partial[1:0];
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      W_IDLE:        if (i_start) state_nxt = W_LOAD;
      W_LOAD: begin
        if (!i_enable[index_r] || (index_r == WIN_W'(WINDOWS - 1))) begin
          state_nxt = W_NEXT;
        end else if (i_ways3[index_r]) begin
          state_nxt = W_DIVIDE;
        end else begin
          state_nxt = W_ROUND_ADD;
        end
      end
      W_DIVIDE:      if (steps_r == STEP_CNT_W'(DIV_CYCLES - 1)) state_nxt = W_EXTRA;
      W_EXTRA:       state_nxt = W_ROUND_ADD;
      W_ROUND_ADD:   state_nxt = W_ROUND_SHIFT;
      W_ROUND_SHIFT: state_nxt = W_SCALE;
      W_SCALE:       state_nxt = W_ACCUMULATE;
      W_ACCUMULATE:  state_nxt = W_NEXT;
      W_NEXT:        state_nxt = (index_r == WIN_W'(WINDOWS - 1)) ? W_IDLE : W_LOAD;
      default:       state_nxt = W_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= W_IDLE;
      index_r <= '0;
      steps_r <= '0;
      acc_r   <= '0;
    end else begin
      state_r <= state_nxt;
      case (state_r)
        W_IDLE: begin
          index_r <= '0;
          acc_r   <= '0;
        end
        W_LOAD:       steps_r <= '0;
        W_DIVIDE:     steps_r <= steps_r + 1'b1;
        W_ACCUMULATE: acc_r <= acc_r + addend_r;
        W_NEXT:       index_r <= index_r + 1'b1;
        default:      ;
      endcase
    end
  end

  // datapath
  always_ff @(posedge i_clk) begin
    case (state_r)
      W_LOAD: begin
        quot_r        <= QUOT_W'(i_size[index_r]) << size_shift;
        rem_r         <= '0;
        ways_log_r    <= i_ways_log[index_r];
        pos_r         <= i_pos[index_r];
        round_shift_r <= round_shift;
        scale_shift_r <= SHIFT_W'(i_ext_log) - SHIFT_W'(EXT_LOG_MIN);
        round_mask_r  <= ~({QUOT_W{1'b1}} << round_shift);
      end
      W_DIVIDE: begin
        quot_r <= quot_nxt;
        rem_r  <= rem_nxt;
      end

      // the last partial stripe adds one granule where it reaches this position
      W_EXTRA:       quot_r <= quot_r + QUOT_W'(pos_r < remainder_ways);
      W_ROUND_ADD:   sum_r <= {1'b0, quot_r} + {1'b0, round_mask_r};
      W_ROUND_SHIFT: count_r <= sum_r >> round_shift_r;
      W_SCALE:       addend_r <= LBASE_W'(count_r << scale_shift_r);
      default:       ;
    endcase
  end

  assign o_busy        = (state_r != W_IDLE);
  assign o_lbase_valid = (state_r == W_LOAD);
  assign o_lbase_index = index_r;
  assign o_lbase       = acc_r;

`ifndef SYNTHESIS
  initial begin
    if (QUOT_W % DIV_STEP != 0) $fatal(1, "clm_mgmt_win: QUOT_W must be a multiple of DIV_STEP");
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == W_IDLE));
  a_divide_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == W_DIVIDE) |-> (steps_r < STEP_CNT_W'(DIV_CYCLES)));
  a_remainder_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == W_EXTRA) |-> (rem_r < 2'd3));
`endif

endmodule
