module clm_host_order_props
  import clm_pkg::*;
#(
    parameter  int ENTRIES      = TAGS,
    parameter  int TAGS_IN_USE  = ENTRIES,
    localparam int IDX_W        = $clog2(ENTRIES),
    localparam int WINDOW_IDX_W = (TAGS_IN_USE > 1) ? $clog2(TAGS_IN_USE) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_alloc_valid,
    input logic [   IDX_W-1:0] i_alloc_tag,
    input logic [AXI_ID_W-1:0] i_alloc_id,
    input logic                i_release_valid,
    input logic [   IDX_W-1:0] i_release_tag,

    // watched tag and id, changed only in reset
    input logic [   IDX_W-1:0] i_watch_tag,
    input logic [AXI_ID_W-1:0] i_watch_id
);

  logic [ENTRIES-1:0]               active;
  logic [ENTRIES-1:0]               head;
  logic [ENTRIES-1:0][AXI_ID_W-1:0] id;

  clm_host_order #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc_valid  (i_alloc_valid),
      .i_alloc_tag    (i_alloc_tag),
      .i_alloc_id     (i_alloc_id),
      .i_release_valid(i_release_valid),
      .i_release_tag  (i_release_tag),
      .o_active       (active),
      .o_head         (head),
      .o_id           (id)
  );

  // reference model: active tags, tags of the watched id, and those older than the watched tag
  logic [ENTRIES-1:0] model_active_r;
  logic [ENTRIES-1:0] model_watch_id_r;
  logic [ENTRIES-1:0] older_r;
  logic [ENTRIES-1:0] alloc_mask;
  logic [ENTRIES-1:0] release_mask;
  logic               watch_alloc;
  logic               watch_active;
  logic               watch_oldest;

  always_comb begin
    alloc_mask = '0;
    if (i_alloc_valid) alloc_mask[i_alloc_tag] = 1'b1;
    release_mask = '0;
    if (i_release_valid) release_mask[i_release_tag] = 1'b1;
  end

  assign watch_alloc  = i_alloc_valid && (i_alloc_tag == i_watch_tag);
  assign watch_active = model_active_r[i_watch_tag];
  assign watch_oldest = ((older_r & model_active_r) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_active_r <= '0;
      older_r        <= '0;
    end else begin
      model_active_r <= (model_active_r & ~release_mask) | alloc_mask;
      if (watch_alloc) begin
        older_r <= model_active_r & model_watch_id_r & ~release_mask;
      end else begin
        older_r <= older_r & ~release_mask;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) model_watch_id_r[i_alloc_tag] <= (i_alloc_id == i_watch_id);
  end

  // watched inputs as last seen
  logic [   IDX_W-1:0] watch_tag_r;
  logic [AXI_ID_W-1:0] watch_id_r;

  always_ff @(posedge i_clk) begin
    watch_tag_r <= i_watch_tag;
    watch_id_r  <= i_watch_id;
  end

  localparam int LEMMA_TAGS = 16;

  logic lemma_chain;

  // the lemma quantifies over triples of tags, so it is built for a window of at most 16 tags
  if (TAGS_IN_USE <= LEMMA_TAGS) begin : g_window
    // chains over the tags in use, for the induction lemmas
    logic [TAGS_IN_USE-1:0][TAGS_IN_USE-1:0] older_m_r;
    logic [TAGS_IN_USE-1:0][AXI_ID_W-1:0]    model_id_r;

    always_ff @(posedge i_clk) begin
      for (int j = 0; j < TAGS_IN_USE; j++) begin
        if (alloc_mask[j]) begin
          model_id_r[j] <= i_alloc_id;
          for (int i = 0; i < TAGS_IN_USE; i++) begin
            older_m_r[i][j] <= model_active_r[i] && !release_mask[i];
            older_m_r[j][i] <= 1'b0;
          end
        end
      end
    end

    always_comb begin
      lemma_chain = ((model_active_r >> TAGS_IN_USE) == '0) && ((older_r >> TAGS_IN_USE) == '0) &&
          (!watch_active || model_watch_id_r[i_watch_tag]) &&
          ((u_dut.head_r & ~model_active_r) == '0) && ((u_dut.tail_r & ~model_active_r) == '0) &&
          ((u_dut.has_next_r & ~model_active_r) == '0);
      for (int i = 0; i < TAGS_IN_USE; i++) begin
        logic has_older;
        logic has_younger;
        logic [IDX_W-1:0] next;
        has_older = 1'b0;
        has_younger = 1'b0;
        next = u_dut.next_r[i];
        for (int j = 0; j < TAGS_IN_USE; j++) begin
          if (model_active_r[i] && model_active_r[j] && (i != j)) begin
            if (older_m_r[i][j] == older_m_r[j][i]) lemma_chain = 1'b0;
            for (int k = 0; k < TAGS_IN_USE; k++) begin
              if (model_active_r[k] && older_m_r[i][j] && older_m_r[j][k] && !older_m_r[i][k])
                lemma_chain = 1'b0;
            end
            if (model_id_r[i] == model_id_r[j]) begin
              if (older_m_r[j][i]) has_older = 1'b1;
              if (older_m_r[i][j]) has_younger = 1'b1;
              // the next pointer names the oldest younger tag of the id
              if (u_dut.has_next_r[i] && older_m_r[i][j] && (32'(next) < TAGS_IN_USE) &&
                  (IDX_W'(j) != next) && !older_m_r[next[WINDOW_IDX_W-1:0]][j])
                lemma_chain = 1'b0;
            end
          end
        end
        // the watched tag's view
        if (model_active_r[i] && (model_watch_id_r[i] != (model_id_r[i] == i_watch_id)))
          lemma_chain = 1'b0;
        if (watch_active && (32'(i_watch_tag) < TAGS_IN_USE) &&
            (older_r[i] != (model_active_r[i] && model_watch_id_r[i] &&
                            older_m_r[i][i_watch_tag[WINDOW_IDX_W-1:0]])))
          lemma_chain = 1'b0;
        if (model_active_r[i]) begin
          if ((u_dut.id_r[i] != model_id_r[i]) || older_m_r[i][i] ||
              (u_dut.head_r[i] == has_older) || (u_dut.tail_r[i] == has_younger) ||
              (u_dut.has_next_r[i] != has_younger))
            lemma_chain = 1'b0;
          if (u_dut.has_next_r[i] &&
              ((32'(next) >= TAGS_IN_USE) || !model_active_r[next] ||
               (model_id_r[next[WINDOW_IDX_W-1:0]] != model_id_r[i]) ||
               !older_m_r[i][next[WINDOW_IDX_W-1:0]]))
            lemma_chain = 1'b0;
        end
      end
    end
  end else begin : g_full
    assign lemma_chain = 1'b1;
  end

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  f_start_in_reset :
  assume property (@(posedge i_clk) !first_cycle_r || !i_rst_n);
  f_watch_stable :
  assume property (@(posedge i_clk) first_cycle_r || !i_rst_n ||
                   ((i_watch_tag == watch_tag_r) && (i_watch_id == watch_id_r)));
  f_watch_id :
  assume property (@(posedge i_clk) !i_rst_n || !watch_alloc || (i_alloc_id == i_watch_id));
  f_tags_in_use :
  assume property (@(posedge i_clk) !i_rst_n || !i_alloc_valid || (32'(i_alloc_tag) < TAGS_IN_USE));
  f_alloc_free :
  assume property (@(posedge i_clk) !i_rst_n || !i_alloc_valid || !model_active_r[i_alloc_tag]);
  f_release_head :
  assume property (@(posedge i_clk) !i_rst_n || !i_release_valid ||
                   (model_active_r[i_release_tag] && head[i_release_tag]));

  // tags held as the model holds them
  f_active :
  assert property (@(posedge i_clk) !i_rst_n || (active == model_active_r));
  f_watch_id_kept :
  assert property (@(posedge i_clk) !i_rst_n || !watch_active || (id[i_watch_tag] == i_watch_id));

  // the watched tag heads its chain exactly when no older tag of its id is active
  f_head_oldest :
  assert property (@(posedge i_clk) !i_rst_n || !watch_active ||
                   (head[i_watch_tag] == watch_oldest));

  // induction lemma
  f_lemma_chain :
  assert property (@(posedge i_clk) !i_rst_n || lemma_chain);
`else
  m_watch_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> $stable(
      i_watch_tag
  ) && $stable(
      i_watch_id
  ));
  m_watch_id :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) watch_alloc |-> i_alloc_id == i_watch_id);
  m_tags_in_use :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> 32'(i_alloc_tag) < TAGS_IN_USE);
  m_alloc_free :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_alloc_valid |-> !model_active_r[i_alloc_tag]);
  m_release_head :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_release_valid |-> model_active_r[i_release_tag] && head[i_release_tag]);

  a_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active == model_active_r);
  a_watch_id_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   watch_active |-> id[i_watch_tag] == i_watch_id);
  a_head_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   watch_active |-> head[i_watch_tag] == watch_oldest);
  a_lemma_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_chain);
`endif

endmodule
