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

  // behavioral model of the register-file macro, read data one cycle after the address
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem_r[i_wr_addr] <= i_wr_data;
  end

  // a read of the address written in the same cycle returns the old word, as the macro does
  always_ff @(posedge i_clk) begin
    if (i_rd_en) o_rd_data <= mem_r[i_rd_addr];
  end

endmodule
