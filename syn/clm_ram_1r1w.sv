module clm_ram_1r1w #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // macro shape, wide words take several columns and deep ones several rows
  localparam int MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [ROW_W-1:0] wr_row;
  logic [ROW_W-1:0] rd_row;
  logic [ROW_W-1:0] read_row_r;
  logic [MACRO_AW-1:0] wr_macro_addr;
  logic [MACRO_AW-1:0] rd_macro_addr;
  logic [COLS*MACRO_WIDTH-1:0] wide_wr_data;
  logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rd_data;

  assign wide_wr_data = (COLS * MACRO_WIDTH)'(i_wr_data);

  if (ROWS > 1) begin : g_rows
    assign wr_row = i_wr_addr[ADDR_W-1:MACRO_AW];
    assign rd_row = i_rd_addr[ADDR_W-1:MACRO_AW];
    assign wr_macro_addr = i_wr_addr[MACRO_AW-1:0];
    assign rd_macro_addr = i_rd_addr[MACRO_AW-1:0];

    // the row of the last read steers the output, so it holds like the macros do
    always_ff @(posedge i_clk) begin
      if (i_rd_en) read_row_r <= rd_row;
    end

    assign o_rd_data = WIDTH'(row_rd_data[read_row_r]);
  end else begin : g_one_row
    assign wr_row = '0;
    assign rd_row = '0;
    assign read_row_r = '0;
    assign wr_macro_addr = MACRO_AW'(i_wr_addr);
    assign rd_macro_addr = MACRO_AW'(i_rd_addr);
    assign o_rd_data = WIDTH'(row_rd_data[0]);
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_wr_en;
    logic row_rd_en;

    assign row_wr_en = i_wr_en && (wr_row == ROW_W'(r));
    assign row_rd_en = i_rd_en && (rd_row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [MACRO_WIDTH-1:0] wd;
      logic [MACRO_WIDTH-1:0] rd;

      assign wd = wide_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

      // the macros have a bit mask, every write here is a whole word
      if (MACRO_DEPTH == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (i_clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_macro_addr),
            .wdata_in (wd),
            .wmask_in ('1),
            .rclk     (i_clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_macro_addr),
            .rdata_out(rd)
        );
      end else if (MACRO_DEPTH == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_macro_addr),
            .wdata_in (wd),
            .wmask_in ('1),
            .rclk     (i_clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_macro_addr),
            .rdata_out(rd)
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_macro_addr),
            .wdata_in (wd),
            .wmask_in ('1),
            .rclk     (i_clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_macro_addr),
            .rdata_out(rd)
        );
      end
    end
  end

endmodule
