module clm_ram_1p #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  // macro shape, the smallest fakeram7 that keeps the word in one or a few columns
  localparam int MACRO_DEPTH = (DEPTH >= 2048) ? 2048 : (DEPTH >= 256) ? 256 :
      (DEPTH >= 128) ? 128 : 64;
  localparam int MACRO_WIDTH = (MACRO_DEPTH == 2048) ? 39 :
      (MACRO_DEPTH == 256) ? ((WIDTH <= 32) ? 32 : (WIDTH <= 34) ? 34 : 256) :
      (MACRO_DEPTH == 128) ? 64 :
      ((WIDTH <= 21) ? 21 : (WIDTH <= 25) ? 25 : (WIDTH <= 28) ? 28 : 256);
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] read_row_r;
  logic [MACRO_AW-1:0] macro_addr;
  logic [COLS*MACRO_WIDTH-1:0] wide_wr_data;
  logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rd_data;

  assign wide_wr_data = (COLS * MACRO_WIDTH)'(i_wr_data);

  // the row of the last read steers the output, so it holds like the macros do
  if (ROWS > 1) begin : g_rows
    assign row = i_addr[ADDR_W-1:MACRO_AW];
    assign macro_addr = i_addr[MACRO_AW-1:0];

    always_ff @(posedge i_clk) begin
      if (i_en && !i_wr) read_row_r <= row;
    end

    assign o_rd_data = WIDTH'(row_rd_data[read_row_r]);
  end else begin : g_one_row
    assign row = '0;
    assign read_row_r = '0;
    assign macro_addr = MACRO_AW'(i_addr);
    assign o_rd_data = WIDTH'(row_rd_data[0]);
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_en;

    assign row_en = i_en && (row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [MACRO_WIDTH-1:0] wd;
      logic [MACRO_WIDTH-1:0] rd;

      assign wd = wide_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

      if (MACRO_DEPTH == 2048) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_wr),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_wr),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 34) begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_wr),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (MACRO_DEPTH == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_wr),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (MACRO_DEPTH == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_wr),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (MACRO_WIDTH == 21) begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_wr),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (MACRO_WIDTH == 25) begin : g_64x25
        fakeram7_64x25 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_wr),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (MACRO_WIDTH == 28) begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_wr),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_wr),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end
    end
  end

endmodule
