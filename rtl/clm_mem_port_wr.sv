module clm_mem_port_wr
  import clm_pkg::*;
#(
    parameter int DEV_AW = 42
) (
    input logic i_clk,
    input logic i_rst_n,

    // ready write from the tracker
    input  logic                      i_pick_valid,
    input  logic      [TRK_IDX_W-1:0] i_pick_idx,
    input  line_req_t                 i_pick_req,
    output logic                      o_take,

    // new entry without a hazard, taken straight away
    input  logic                      i_alloc_valid,
    input  logic                      i_alloc_clear,
    input  logic      [TRK_IDX_W-1:0] i_alloc_idx,
    input  line_req_t                 i_alloc,
    output logic                      o_alloc_issue,

    // write-data pull, the head write and the one behind it, granted a cycle after the request
    output logic                o_pull_valid,
    output logic   [HOST_W-1:0] o_pull_host,
    output logic   [SLOT_W-1:0] o_pull_slot,
    output logic                o_pull_next_valid,
    output logic   [HOST_W-1:0] o_pull_next_host,
    output logic   [SLOT_W-1:0] o_pull_next_slot,
    input  logic                i_pull_ready,
    input  logic                i_pull_data_valid,
    input  wline_t              i_pull_data,

    // aw and w channels
    output logic                o_awvalid,
    input  logic                i_awready,
    output logic [MEM_ID_W-1:0] o_awid,
    output logic [  DEV_AW-1:0] o_awaddr,
    output logic                o_wvalid,
    input  logic                i_wready,
    output logic [  DATA_W-1:0] o_wdata,
    output logic [  STRB_W-1:0] o_wstrb,

    // write on the dram, both handshakes done
    output logic                 o_sent_valid,
    output logic [TRK_IDX_W-1:0] o_sent_idx,

    // write accepted
    output logic                  o_wack_valid,
    output wack_t                 o_wack,
    output logic  [TRK_IDX_W-1:0] o_wack_idx
);

  localparam int STAGE_DEPTH = 4;
  localparam int STAGE_CNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int ADDR_FULL_W = LINE_AW + LINE_OFF_W;

  typedef struct packed {
    logic [TRK_IDX_W-1:0] idx;
    line_req_t            req;
  } wr_cmd_t;

  typedef struct packed {
    wr_cmd_t cmd;
    wline_t  line;
  } wr_elem_t;

  localparam int ELEM_W = $bits(wr_elem_t);

  // launch queue, the head write and the one behind it
  logic                       launch_valid_r;
  wr_cmd_t                    launch_cmd_r;
  logic                       next_valid_r;
  wr_cmd_t                    next_cmd_r;
  logic                       launch_fire;
  logic                       launch_skip;
  logic                       launch_load;
  logic                       launch_new;
  wr_cmd_t                    new_cmd;
  logic                       head_load;
  logic                       head_from_next;
  logic                       next_load;
  logic                       next_pull;
  logic     [STAGE_CNT_W-1:0] stage_used_r;
  logic     [STAGE_CNT_W-1:0] stage_used_nxt;
  logic                       credit_ok;
  logic                       credit_two;

  // pull latency stages
  logic                       stage1_valid_r;
  wr_cmd_t                    stage1_cmd_r;
  logic                       stage2_valid_r;
  wr_cmd_t                    stage2_cmd_r;

  // staging fifo with fall-through head
  wr_elem_t                   arrive_elem;
  logic                       fifo_push;
  logic                       fifo_pop;
  logic                       fifo_full;
  logic                       fifo_empty;
  wr_elem_t                   fifo_head;
  logic     [STAGE_CNT_W-1:0] fifo_count;
  logic                       head_valid;
  wr_elem_t                   head_elem;

  // channel progress of the head
  logic                       aw_done_r;
  logic                       w_done_r;
  logic                       aw_fire;
  logic                       w_fire;
  logic                       head_pass;
  // the small build leaves the upper address bits zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [ADDR_FULL_W-1:0] head_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                       wack_valid_r;
  wack_t                      wack_r;
  logic     [  TRK_IDX_W-1:0] wack_idx_r;

  // Staging room for the head, and for the write behind it once the head has left. The lines
  // in the pull stages and the fifo are counted in a register of their own, so that the pull
  // requests come from registers through a small decode.
  assign stage_used_nxt = stage_used_r + STAGE_CNT_W'(launch_fire) - STAGE_CNT_W'(head_pass);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_used_r <= '0;
    end else begin
      stage_used_r <= stage_used_nxt;
    end
  end

  assign credit_ok = stage_used_r < STAGE_CNT_W'(STAGE_DEPTH);
  assign credit_two = stage_used_r < STAGE_CNT_W'(STAGE_DEPTH - 1);

  // launch
  assign launch_fire = launch_valid_r && credit_ok && (launch_cmd_r.req.maint || i_pull_ready);
  assign launch_skip = launch_valid_r && credit_ok && launch_cmd_r.req.maint;
  assign launch_load = !next_valid_r || launch_fire;
  assign o_take = launch_load && i_pick_valid;
  assign o_alloc_issue = launch_load && !i_pick_valid && i_alloc_valid && i_alloc.write &&
      i_alloc_clear;
  assign launch_new = o_take || o_alloc_issue;

  always_comb begin
    new_cmd.idx = o_take ? i_pick_idx : i_alloc_idx;
    new_cmd.req = o_take ? i_pick_req : i_alloc;
  end

  always_comb begin
    head_load      = 1'b0;
    head_from_next = 1'b0;
    next_load      = 1'b0;
    if (launch_fire && next_valid_r) begin
      head_load      = 1'b1;
      head_from_next = 1'b1;
      next_load      = launch_new;
    end else if (launch_fire || !launch_valid_r) begin
      head_load = launch_new;
    end else begin
      next_load = launch_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_valid_r <= 1'b0;
      next_valid_r   <= 1'b0;
    end else begin
      launch_valid_r <= head_load || (launch_valid_r && !launch_fire);
      next_valid_r   <= next_load || (next_valid_r && !launch_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) launch_cmd_r <= head_from_next ? next_cmd_r : new_cmd;
    if (next_load) next_cmd_r <= new_cmd;
  end

  // Pull requests, withheld while the staging fifo has no room for the data. The pull network
  // grants a request in the cycle after it, so the write behind the head is offered as well,
  // and is offered first when a zero-fill head leaves without a pull.
  assign next_pull = next_valid_r && !next_cmd_r.req.maint && credit_two;

  always_comb begin
    if (launch_skip) begin
      o_pull_valid = next_pull;
      o_pull_host  = next_cmd_r.req.host;
      o_pull_slot  = next_cmd_r.req.slot;
    end else begin
      o_pull_valid = launch_valid_r && !launch_cmd_r.req.maint && credit_ok;
      o_pull_host  = launch_cmd_r.req.host;
      o_pull_slot  = launch_cmd_r.req.slot;
    end
  end

  assign o_pull_next_valid = next_pull;
  assign o_pull_next_host  = next_cmd_r.req.host;
  assign o_pull_next_slot  = next_cmd_r.req.slot;

  // data returns two cycles after the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= launch_fire;
      stage2_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch_fire) stage1_cmd_r <= launch_cmd_r;
    if (stage1_valid_r) stage2_cmd_r <= stage1_cmd_r;
  end

  // zero-fill lines carry zero data and a full strobe
  always_comb begin
    arrive_elem.cmd = stage2_cmd_r;
    if (stage2_cmd_r.req.maint) begin
      arrive_elem.line.strb = '1;
      arrive_elem.line.data = '0;
    end else begin
      arrive_elem.line = i_pull_data;
    end
  end

  // staging
  clm_fifo #(
      .WIDTH(ELEM_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (arrive_elem),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_data (fifo_head),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  assign head_valid = !fifo_empty || stage2_valid_r;
  assign head_elem  = fifo_empty ? arrive_elem : fifo_head;

  // aw and w of the head go out together and may complete in either order
  assign o_awvalid  = head_valid && !aw_done_r;
  assign o_wvalid   = head_valid && !w_done_r;
  assign aw_fire    = o_awvalid && i_awready;
  assign w_fire     = o_wvalid && i_wready;
  assign head_pass  = head_valid && (aw_done_r || aw_fire) && (w_done_r || w_fire);
  assign fifo_push  = stage2_valid_r && !(fifo_empty && head_pass);
  assign fifo_pop   = !fifo_empty && head_pass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_done_r <= 1'b0;
      w_done_r  <= 1'b0;
    end else if (head_pass) begin
      aw_done_r <= 1'b0;
      w_done_r  <= 1'b0;
    end else begin
      aw_done_r <= aw_done_r || aw_fire;
      w_done_r  <= w_done_r || w_fire;
    end
  end

  assign head_addr = {head_elem.cmd.req.line_addr, LINE_OFF_W'(0)};
  assign o_awid    = head_elem.cmd.idx;
  assign o_awaddr  = head_addr[DEV_AW-1:0];
  assign o_wdata   = head_elem.line.data;
  assign o_wstrb   = head_elem.line.strb;

  assign o_sent_valid = head_pass;
  assign o_sent_idx   = head_elem.cmd.idx;

  // write accepted notice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wack_valid_r <= 1'b0;
    end else begin
      wack_valid_r <= head_pass && !head_elem.cmd.req.maint;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_pass) begin
      wack_r.host  <= head_elem.cmd.req.host;
      wack_r.tag   <= head_elem.cmd.req.tag;
      wack_r.slot  <= head_elem.cmd.req.slot;
      wack_r.level <= head_elem.cmd.req.level;
      wack_idx_r   <= head_elem.cmd.idx;
    end
  end

  assign o_wack_valid = wack_valid_r;
  assign o_wack       = wack_r;
  assign o_wack_idx   = wack_idx_r;

`ifndef SYNTHESIS
  a_pull_data_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pull_data_valid == (stage2_valid_r && !stage2_cmd_r.req.maint))
  else $error("clm_mem_port_wr: pull data out of step with its grant");
  a_grant_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pull_ready |-> launch_valid_r && !launch_cmd_r.req.maint && credit_ok)
  else $error("clm_mem_port_wr: pull grant without its write at the head");
  a_pull_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pull_valid && !launch_skip && !i_pull_ready |=>
                   launch_valid_r && $stable(
      launch_cmd_r
  ));
  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_valid_r |-> launch_valid_r);
  a_stage_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(stage_used_r) == 32'(fifo_count) + 32'(stage1_valid_r) + 32'(stage2_valid_r))
  else $error("clm_mem_port_wr: staging count out of step");
  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> !fifo_full)
  else $error("clm_mem_port_wr: staging fifo overflow");
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awid
  ) && $stable(
      o_awaddr
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  ));
  a_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> i_pick_req.write);
`endif

endmodule
