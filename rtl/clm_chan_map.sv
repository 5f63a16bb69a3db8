module clm_chan_map
  import clm_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int DEV_AW = 42
) (
    input  chan_cfg_t               i_cfg,
    input  logic      [LINE_AW-1:0] i_dev_line,
    input  logic      [LINES_W-1:0] i_lines,
    output logic                    o_split,
    output logic      [ PORT_W-1:0] o_port0,
    output logic      [LINES_W-1:0] o_lines0,
    output logic      [LINE_AW-1:0] o_local0,
    output logic      [ PORT_W-1:0] o_port1,
    output logic      [LINES_W-1:0] o_lines1,
    output logic      [LINE_AW-1:0] o_local1
);

  localparam int DEV_LINE_W = DEV_AW - LINE_OFF_W;
  localparam int GRAN_LINE_W = CGRAN_LOG_MAX - LINE_OFF_W;

  logic [            2:0] gran_lines_log;
  logic [    LINE_AW-1:0] gran_mask;
  logic [     PORT_W-1:0] port_mask;
  logic [    LINE_AW-1:0] dev_line;
  logic [GRAN_LINE_W-1:0] granule_tail;
  logic [  GRAN_LINE_W:0] head_lines;
  logic                   crosses;
  logic [    LINE_AW-1:0] next_line;

  function automatic logic [PORT_W-1:0] port_select(
      input logic [LINE_AW-1:0] line, input logic [2:0] gran_log, input logic [1:0] ports_log,
      input logic fold, input logic [PORT_W-1:0] mask);
    logic [PORT_W-1:0] select;
    logic [PORT_W-1:0] folded;
    select = PORT_W'(line >> gran_log) & mask;
    folded = PORT_W'(line >> (4'(gran_log) + 4'(ports_log))) & mask;
    return fold ? (select ^ folded) : select;
  endfunction

  // the select bits leave the port-local address
  function automatic logic [LINE_AW-1:0] port_local(input logic [LINE_AW-1:0] line,
                                                    input logic [1:0] ports_log,
                                                    input logic [LINE_AW-1:0] low_mask);
    return ((line >> ports_log) & ~low_mask) | (line & low_mask);
  endfunction

  always_comb begin
    gran_lines_log = 3'(i_cfg.gran_log - 4'(LINE_OFF_W));
    gran_mask = ~({LINE_AW{1'b1}} << gran_lines_log);
    port_mask = ~({PORT_W{1'b1}} << i_cfg.ports_log);
    dev_line = i_dev_line & LINE_AW'({DEV_LINE_W{1'b1}});

    // lines from the first one to the end of its channel granule
    granule_tail = ~dev_line[GRAN_LINE_W-1:0] & gran_mask[GRAN_LINE_W-1:0];
    head_lines = {1'b0, granule_tail} + (GRAN_LINE_W + 1)'(1);
    crosses = ((GRAN_LINE_W + 1)'(i_lines) > head_lines);
    next_line = (dev_line | gran_mask) + LINE_AW'(1);

    o_port0 = port_select(dev_line, gran_lines_log, i_cfg.ports_log, i_cfg.fold, port_mask);
    o_port1 = port_select(next_line, gran_lines_log, i_cfg.ports_log, i_cfg.fold, port_mask);
    o_local0 = port_local(dev_line, i_cfg.ports_log, gran_mask);
    o_local1 = port_local(next_line, i_cfg.ports_log, gran_mask);

    // both sides on one port stay one piece, as their local lines are consecutive
    o_split = crosses && (o_port0 != o_port1);
    o_lines0 = o_split ? LINES_W'(head_lines) : i_lines;
    o_lines1 = o_split ? (i_lines - LINES_W'(head_lines)) : '0;
  end

  if (NUM_PORTS > (1 << PORT_W) || DEV_LINE_W > LINE_AW) begin : g_bad_build
    $error("clm_chan_map: build parameters out of range");
  end

endmodule
