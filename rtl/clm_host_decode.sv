module clm_host_decode
  import clm_pkg::*;
#(
    parameter int FMAP_ENTRIES = 2048
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_flush,
    input  logic i_stall,
    output logic o_ready,

    // request allocated in cycle 1
    input logic               i_valid,
    input logic               i_write,
    input logic [  TAG_W-1:0] i_tag,
    input logic [HADDR_W-1:0] i_addr,
    input logic [        7:0] i_len,
    input logic [        2:0] i_size,
    input logic [        1:0] i_burst,
    input logic [LINES_W-1:0] i_lines,
    input logic               i_burst_error,

    input win_cfg_t [WINDOWS-1:0] i_win,
    input logic [EXT_LOG_W-1:0] i_ext_log,

    // end of cycle 3
    output logic                      o_valid,
    output logic                      o_write,
    output logic     [     TAG_W-1:0] o_tag,
    output dec_err_e                  o_err,
    output logic     [   LINES_W-1:0] o_lines,
    output logic     [      LX_W-1:0] o_lx,
    output logic     [EXT_LINE_W-1:0] o_ext_line
);

  localparam int LX_BITS = $clog2(FMAP_ENTRIES);
  localparam int SPAN_W = 15;
  localparam int LOW_W = 15;
  localparam int LINE_ADDR_W = HADDR_W - LINE_OFF_W;
  localparam int BLOCK_SHIFT = HGRAN_LOG_MIN;
  localparam int BLOCK_W = HADDR_W - BLOCK_SHIFT;
  localparam int GRAN_SETTINGS = HGRAN_LOG_MAX - HGRAN_LOG_MIN + 1;
  localparam int GRAN_LINE_W = HGRAN_LOG_MAX - LINE_OFF_W;
  localparam int WAYS_LOG_MAX = 4;
  localparam int QUOT_W = LBASE_W + LBASE_SHIFT - BLOCK_SHIFT + WAYS_LOG_MAX + 1;
  localparam int LOGICAL_W = QUOT_W + BLOCK_SHIFT - LINE_OFF_W;
  localparam int SHIFT_W = 6;

  logic advance;

  assign advance = !i_stall;
  assign o_ready = advance;

  // stage 1: first and last byte of the burst
  // The burst checks and the line count are taken from the allocation of the same cycle, where
  // a failed burst counts the one buffer slot it holds.
  logic [              6:0] size_mask;
  logic [       SPAN_W-1:0] span;
  logic                     wrap;
  logic [        LOW_W-1:0] burst_base;
  logic [        LOW_W-1:0] first_line_low;
  logic [        LOW_W-1:0] burst_end;
  logic [GRAN_SETTINGS-1:0] gran_cross;

  always_comb begin
    size_mask = ~(7'h7f << i_size);
    span = (SPAN_W'(i_len) << i_size) | SPAN_W'(size_mask);

    // a wrap burst covers its aligned container
    wrap = (i_burst == AXI_BURST_WRAP);
    burst_base = i_addr[LOW_W-1:0] & ~(wrap ? span : SPAN_W'(size_mask));
    first_line_low = {burst_base[LOW_W-1:LINE_OFF_W], LINE_OFF_W'(0)};
    burst_end = burst_base + span;

    // first line start against last byte, for every granule setting
    for (int i = 0; i < GRAN_SETTINGS; i++) begin
      gran_cross[i] = (((first_line_low ^ burst_end) >> (HGRAN_LOG_MIN + i)) != '0);
    end
  end

  // stage 1: window decode
  logic     [     UNIT_W-1:0]             addr_unit;
  logic     [    WINDOWS-1:0][  UNIT_W:0] unit_offset;
  logic     [    WINDOWS-1:0][UNIT_W+1:0] end_gap;
  logic     [    WINDOWS-1:0]             window_hit;
  logic     [    WINDOWS-1:0]             window_sel;
  logic                                   window_found;
  logic     [     UNIT_W-1:0]             sel_unit_offset;
  win_cfg_t                               sel_window;
  logic     [LINE_ADDR_W-1:0]             line_offset;

  assign addr_unit = i_addr[HADDR_W-1:UNIT_SHIFT];

  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      unit_offset[w] = {1'b0, addr_unit} - {1'b0, i_win[w].base};
      end_gap[w] = {2'b0, addr_unit} - {2'b0, i_win[w].base} - {2'b0, i_win[w].size};
      window_hit[w] = i_win[w].enable && !unit_offset[w][UNIT_W] && end_gap[w][UNIT_W+1];
    end

    // lowest hitting window
    window_sel   = '0;
    window_found = 1'b0;
    for (int w = 0; w < WINDOWS; w++) begin
      if (window_hit[w] && !window_found) begin
        window_sel[w] = 1'b1;
        window_found  = 1'b1;
      end
    end

    sel_unit_offset = '0;
    sel_window = '0;
    for (int w = 0; w < WINDOWS; w++) begin
      sel_unit_offset = sel_unit_offset | (unit_offset[w][UNIT_W-1:0] & {UNIT_W{window_sel[w]}});
      sel_window = sel_window | (i_win[w] & {$bits(win_cfg_t) {window_sel[w]}});
    end

    line_offset = {sel_unit_offset, i_addr[UNIT_SHIFT-1:LOW_W], burst_base[LOW_W-1:LINE_OFF_W]};
  end

  // stage 2 operands
  logic                     stage2_valid_r;
  logic                     stage2_write_r;
  logic [        TAG_W-1:0] stage2_tag_r;
  logic [      LINES_W-1:0] stage2_lines_r;
  logic                     stage2_burst_error_r;
  logic                     stage2_window_miss_r;
  logic [  LINE_ADDR_W-1:0] stage2_line_offset_r;
  logic [GRAN_SETTINGS-1:0] stage2_gran_cross_r;
  logic                     stage2_ways3_r;
  logic [              2:0] stage2_ways_log_r;
  logic [              3:0] stage2_gran_log_r;
  logic [              3:0] stage2_pos_r;
  logic [      LBASE_W-1:0] stage2_lbase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage2_valid_r <= 1'b0;
    end else if (advance) begin
      stage2_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && i_valid) begin
      stage2_write_r       <= i_write;
      stage2_tag_r         <= i_tag;
      stage2_lines_r       <= i_lines;
      stage2_burst_error_r <= i_burst_error;
      stage2_window_miss_r <= !window_found;
      stage2_line_offset_r <= line_offset;
      stage2_gran_cross_r  <= gran_cross;
      stage2_ways3_r       <= sel_window.ways3;
      stage2_ways_log_r    <= sel_window.ways_log;
      stage2_gran_log_r    <= sel_window.gran_log;
      stage2_pos_r         <= sel_window.pos;
      stage2_lbase_r       <= sel_window.lbase;
    end
  end

  // stage 2: chunk residue, position and granule checks
  logic [            4:0] chunk_shift;
  logic [    BLOCK_W-1:0] block_offset;
  logic [    BLOCK_W-1:0] stripe_offset;
  logic [     QUOT_W-1:0] base_addend;
  logic [            1:0] stripe_residue;
  logic [            1:0] chunk_residue;
  logic [            3:0] low_position;
  logic [            3:0] position;
  logic                   interleaved;
  logic                   gran_crossed;
  logic                   decode_error;
  logic [GRAN_LINE_W-1:0] granule_line;

  always_comb begin
    chunk_shift = 5'(stage2_gran_log_r) + 5'(stage2_ways_log_r);
    block_offset = stage2_line_offset_r[LINE_ADDR_W-1:BLOCK_SHIFT-LINE_OFF_W];

    // the offset keeps its place, so the divider sees chunk >> ways_log scaled by a power of two
    stripe_offset = block_offset & ({BLOCK_W{1'b1}} << (chunk_shift - 5'(BLOCK_SHIFT)));
    base_addend = QUOT_W'(stage2_lbase_r) << (LBASE_SHIFT - BLOCK_SHIFT + int'(stage2_ways_log_r));

    // 2^(odd) is 2 mod 3, so the residue of an odd-scaled stripe index is swapped
    chunk_residue = stripe_residue;
    if (chunk_shift[0]) begin
      chunk_residue = (stripe_residue == 2'd1) ? 2'd2 : (stripe_residue == 2'd2) ? 2'd1 : 2'd0;
    end

    low_position = 4'(stage2_line_offset_r >> (stage2_gran_log_r - 4'(LINE_OFF_W))) &
        ~(4'hf << stage2_ways_log_r);
    position = low_position | (stage2_ways3_r ? (4'(chunk_residue) << stage2_ways_log_r) : 4'd0);
    interleaved = stage2_ways3_r || (stage2_ways_log_r != 3'd0);

    gran_crossed = 1'b0;
    for (int i = 0; i < GRAN_SETTINGS; i++) begin
      if (stage2_gran_log_r == 4'(HGRAN_LOG_MIN + i)) gran_crossed = stage2_gran_cross_r[i];
    end

    decode_error = stage2_window_miss_r ||
        (interleaved && ((position != stage2_pos_r) || gran_crossed));

    granule_line = stage2_line_offset_r[GRAN_LINE_W-1:0] &
        ~({GRAN_LINE_W{1'b1}} << (stage2_gran_log_r - 4'(LINE_OFF_W)));
  end

  // stages 2 and 3: divide by 3 with the logical base folded in
  logic [QUOT_W-1:0] quotient;

  clm_div3 #(
      .WIDTH(QUOT_W)
  ) u_div3 (
      .i_clk     (i_clk),
      .i_advance (advance),
      .i_by3     (stage2_ways3_r),
      .i_dividend(QUOT_W'(stripe_offset)),
      .i_addend  (base_addend),
      .o_residue (stripe_residue),
      .o_quotient(quotient)
  );

  // stage 3 operands
  logic                   stage3_valid_r;
  logic                   stage3_write_r;
  logic [      TAG_W-1:0] stage3_tag_r;
  logic [    LINES_W-1:0] stage3_lines_r;
  logic                   stage3_burst_error_r;
  logic                   stage3_decode_error_r;
  logic [            4:0] stage3_chunk_shift_r;
  logic [            2:0] stage3_ways_log_r;
  logic [GRAN_LINE_W-1:0] stage3_granule_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage3_valid_r <= 1'b0;
    end else if (advance) begin
      stage3_valid_r <= stage2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && stage2_valid_r) begin
      stage3_write_r        <= stage2_write_r;
      stage3_tag_r          <= stage2_tag_r;
      stage3_lines_r        <= stage2_lines_r;
      stage3_burst_error_r  <= stage2_burst_error_r;
      stage3_decode_error_r <= decode_error;
      stage3_chunk_shift_r  <= chunk_shift;
      stage3_ways_log_r     <= stage2_ways_log_r;
      stage3_granule_line_r <= granule_line;
    end
  end

  // stage 3: logical line address, extent index and line in extent
  logic     [    QUOT_W-1:0] logical_block;
  logic     [ LOGICAL_W-1:0] logical_line;
  logic     [   SHIFT_W-1:0] extent_shift;
  logic     [ LOGICAL_W-1:0] range_mask;
  logic     [      LX_W-1:0] extent_index;
  logic                      range_error;
  logic     [EXT_LINE_W-1:0] ext_line;
  dec_err_e                  error;

  always_comb begin
    logical_block = ((quotient & ({QUOT_W{1'b1}} << (stage3_chunk_shift_r - 5'(BLOCK_SHIFT))))
        >> stage3_ways_log_r) | QUOT_W'(stage3_granule_line_r >> (BLOCK_SHIFT - LINE_OFF_W));
    logical_line = {logical_block, stage3_granule_line_r[BLOCK_SHIFT-LINE_OFF_W-1:0]};

    extent_shift = SHIFT_W'(i_ext_log) - SHIFT_W'(LINE_OFF_W);
    extent_index = LX_W'(logical_line >> extent_shift);
    range_mask = {LOGICAL_W{1'b1}} << (extent_shift + SHIFT_W'(LX_BITS));
    range_error = ((logical_line & range_mask) != '0);
    ext_line = logical_line[EXT_LINE_W-1:0] & ~({EXT_LINE_W{1'b1}} << extent_shift);

    if (stage3_burst_error_r) error = DERR_BURST;
    else if (stage3_decode_error_r) error = DERR_DECODE;
    else if (range_error) error = DERR_RANGE;
    else error = DERR_NONE;
  end

  // output register
  logic                      out_valid_r;
  logic                      out_write_r;
  logic     [     TAG_W-1:0] out_tag_r;
  dec_err_e                  out_err_r;
  logic     [   LINES_W-1:0] out_lines_r;
  logic     [      LX_W-1:0] out_lx_r;
  logic     [EXT_LINE_W-1:0] out_ext_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r <= stage3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && stage3_valid_r) begin
      out_write_r    <= stage3_write_r;
      out_tag_r      <= stage3_tag_r;
      out_err_r      <= error;
      out_lines_r    <= stage3_lines_r;
      out_lx_r       <= extent_index;
      out_ext_line_r <= ext_line;
    end
  end

  assign o_valid    = out_valid_r;
  assign o_write    = out_write_r;
  assign o_tag      = out_tag_r;
  assign o_err      = out_err_r;
  assign o_lines    = out_lines_r;
  assign o_lx       = out_lx_r;
  assign o_ext_line = out_ext_line_r;

  if (FMAP_ENTRIES != (1 << LX_BITS) || LX_BITS > LX_W) begin : g_bad_build
    $error("clm_host_decode: FMAP_ENTRIES must be a power of two of at most 2^LX_W");
  end

`ifndef SYNTHESIS
  a_no_accept_in_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !i_stall)
  else $error("clm_host_decode: request offered while stalled");

  logic [4:0] window_ways;
  logic       window_legal;

  assign window_ways = ways_count(stage2_ways3_r, stage2_ways_log_r);
  assign window_legal = (int'(stage2_gran_log_r) inside {[HGRAN_LOG_MIN : HGRAN_LOG_MAX]}) &&
      (stage2_ways_log_r <= (stage2_ways3_r ? 3'd2 : 3'd4)) && (5'(stage2_pos_r) < window_ways);

  a_window_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stage2_valid_r && !stage2_window_miss_r) |-> window_legal)
  else $error("clm_host_decode: hit window with an illegal interleave setting");

  a_ext_log_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage3_valid_r |-> (int'(i_ext_log) inside {[EXT_LOG_MIN : EXT_LOG_MAX]}))
  else $error("clm_host_decode: extent size out of range");

  a_lines_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_lines inside {[1 : MAX_LINES]}));

  logic [EXT_LINE_W+LX_W+LINES_W+TAG_W+3:0] output_word;
  logic [EXT_LINE_W+LX_W+LINES_W+TAG_W+3:0] output_word_r;

  assign output_word = {o_valid, o_write, o_tag, o_err, o_lines, o_lx, o_ext_line};

  always_ff @(posedge i_clk) output_word_r <= output_word;

  a_stall_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_stall && !i_flush) |=> (output_word == output_word_r));

  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !o_valid);
`endif

endmodule
