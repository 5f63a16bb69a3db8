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

  // behavioral model of the one-port macro, read data one cycle after the address
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en && i_wr) mem_r[i_addr] <= i_wr_data;
  end

  always_ff @(posedge i_clk) begin
    if (i_en && !i_wr) o_rd_data <= mem_r[i_addr];
  end

endmodule
