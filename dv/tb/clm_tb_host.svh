class clm_tb_host;
  virtual clm_tb_host_if vif;
  int index;
  clm_tb_rng rng;
  clm_tb_scoreboard sb;

  // requests waiting for their address handshake, and writes sending data
  clm_tb_req ar_q[$];
  clm_tb_req aw_q[$];
  clm_tb_req w_q[$];
  clm_tb_req ar_cur;
  clm_tb_req aw_cur;
  int w_beat;
  bit w_shown;

  // knobs
  int rready_pct = 100;
  int bready_pct = 100;
  int gap_pct = 0;
  bit link_up = 1;
  bit rst_seen;

  // checks on the slave
  bit r_stall;
  bit [7:0] r_id_held;
  line_t r_data_held;
  bit [4:0] r_misc_held;
  bit r_mid_burst;
  bit b_stall;
  bit [11:0] b_held;

  // statistics
  longint ar_stall_cycles;
  longint aw_stall_cycles;
  longint rready_cycles;
  longint r_beats;
  longint accepted;
  longint t_first_ready = -1;
  longint t_first_arready = -1;

  function new(int index, virtual clm_tb_host_if vif, clm_tb_scoreboard sb, bit [63:0] seed);
    this.index = index;
    this.vif = vif;
    this.sb = sb;
    rng = new(seed * 64'h1_0001 + 64'(index) * 64'h9E37 + 64'h51);
  endfunction

  function clm_tb_req make(bit write, int id, addr_t addr, int len, int size, int burst);
    clm_tb_req req = new();
    req.host = index;
    req.write = write;
    req.id = id;
    req.addr = addr & ((64'd1 << HOST_ADDR_BITS) - 1);
    req.len = len;
    req.size = size;
    req.burst = burst;
    req.build();
    return req;
  endfunction

  function clm_tb_req read(int id, addr_t addr, int len = 0, int size = 6, int burst = BURST_INCR);
    clm_tb_req req = make(0, id, addr, len, size, burst);
    ar_q.push_back(req);
    return req;
  endfunction

  // write with random data; strobes cover the beat's lanes, or a random non-empty part of them
  function clm_tb_req write(int id, addr_t addr, int len = 0, int size = 6, int burst = BURST_INCR,
                            bit partial = 0);
    clm_tb_req req = make(1, id, addr, len, size, burst);
    for (int b = 0; b <= len; b++) begin
      strb_t lanes = req.beat_lanes(b);
      strb_t strb = lanes;
      if (partial) begin
        strb = lanes & strb_t'(rng.next());
        if (strb == '0) strb = lanes;
      end
      req.beat_data.push_back(rng.line());
      req.beat_strb.push_back(strb);
    end
    req.merge();
    aw_q.push_back(req);
    return req;
  endfunction

  function int queued();
    return ar_q.size() + aw_q.size() + (ar_cur != null) + (aw_cur != null);
  endfunction

  function bit idle();
    return queued() == 0 && w_q.size() == 0 && sb.outstanding[index] == 0;
  endfunction

  // block reset: requests already accepted are abandoned, the one on each address channel stays
  function void abandon();
    w_q.delete();
    w_beat = 0;
    w_shown = 0;
    r_stall = 0;
    b_stall = 0;
    r_mid_burst = 0;
  endfunction

  // a dropped link stops driving, everything not yet accepted is lost; what the bus shows now
  // stays until the next falling edge, because the block may take it on the coming edge
  function void drop_link();
    link_up = 0;
    ar_q.delete();
    aw_q.delete();
  endfunction

  function void restart();
    link_up = 1;
    abandon();
  endfunction

  function void sample (longint now, bit rst_n);
    bit ready_high = vif.awready || vif.arready || vif.wready;
    if (rst_n && ready_high && t_first_ready < 0) t_first_ready = now;
    if (rst_n && vif.arready && t_first_arready < 0) t_first_arready = now;

    // Slave stability while stalled. In the cycles in which its HOST_DOWN can stop the port, a
    // held R or B withdrawn or a burst cut short is the stop, and from then on the port shows no
    // ready and no valid.
    if (rst_n && !rst_seen) sb.stop_due(index);
    if (rst_n && !rst_seen && !sb.host_stopped[index]) begin
      bit r_withdrawn = r_stall && !vif.rvalid;
      bit r_cut = r_mid_burst && !vif.rvalid;
      bit b_withdrawn = b_stall && !vif.bvalid;
      if ((r_withdrawn || r_cut || b_withdrawn) && sb.may_stop(index)) begin
        sb.port_stopped(index, r_withdrawn ? "R withdrawn" : r_cut ? "burst cut" : "B withdrawn");
      end else begin
        if (r_stall && (!vif.rvalid || vif.rid != r_id_held || vif.rdata != r_data_held ||
                        {vif.rresp, vif.rlast, vif.ruser} != r_misc_held))
          sb.fail($sformatf("host %0d: R changed while RVALID was stalled", index));
        if (b_stall && (!vif.bvalid || {vif.bid, vif.bresp, vif.buser} != b_held))
          sb.fail($sformatf("host %0d: B changed while BVALID was stalled", index));
        if (r_cut) sb.fail($sformatf("host %0d: gap in the R beats of a burst", index));
      end
    end
    if (rst_n && !rst_seen) sb.ready_check(index, vif.arready, vif.awready);
    if (sb.host_stopped[index] && ready_high)
      sb.fail($sformatf("host %0d: ready high while the host is down", index));
    if (rst_n && ready_high) sb.last_ready[index] = now;
    if (rst_n && (vif.rvalid || vif.bvalid)) sb.last_valid[index] = now;
    if (rst_n && sb.host_stopped[index] && (vif.rvalid || vif.bvalid))
      sb.fail($sformatf("host %0d: RVALID or BVALID high while the host is down", index));

    if (vif.arvalid && !vif.arready) ar_stall_cycles++;
    if (vif.awvalid && !vif.awready) aw_stall_cycles++;
    if (rst_n && vif.rready) rready_cycles++;
    if (rst_n && vif.rvalid && vif.rready) r_beats++;

    // the first edge of a synchronous reset still sees the state from before it
    if (!rst_n && rst_seen && ready_high) sb.fail($sformatf("host %0d: ready in reset", index));
    rst_seen = !rst_n;

    if (vif.arvalid && vif.arready) begin
      sb.accept(ar_cur);
      accepted++;
      ar_cur = null;
    end
    if (vif.awvalid && vif.awready) begin
      sb.accept(aw_cur);
      accepted++;
      w_q.push_back(aw_cur);
      aw_cur = null;
    end
    if (vif.wvalid && vif.wready) begin
      w_shown = 0;
      w_beat++;
      if (w_beat == w_q[0].len + 1) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end
    if (vif.rvalid) sb.r_shown(index, vif.rid);
    if (vif.rvalid && vif.rready) begin
      if (sb.host_stopped[index]) sb.fail($sformatf("host %0d: R while the host is down", index));
      sb.last_r[index] = now;
      sb.r_beat(index, vif.rid, vif.rdata, vif.rresp, vif.rlast, vif.ruser);
    end
    if (vif.bvalid && vif.bready) begin
      if (sb.host_stopped[index]) sb.fail($sformatf("host %0d: B while the host is down", index));
      sb.last_b[index] = now;
      sb.b_resp(index, vif.bid, vif.bresp, vif.buser);
    end

    r_mid_burst = vif.rvalid && vif.rready && !vif.rlast;
    r_stall = vif.rvalid && !vif.rready && rst_n;
    r_id_held = vif.rid;
    r_data_held = vif.rdata;
    r_misc_held = {vif.rresp, vif.rlast, vif.ruser};
    b_stall = vif.bvalid && !vif.bready && rst_n;
    b_held = {vif.bid, vif.bresp, vif.buser};
  endfunction

  function void drive(longint now);
    if (!link_up) begin
      ar_cur = null;
      aw_cur = null;
      w_q.delete();
      w_beat = 0;
      w_shown = 0;
      vif.arvalid = 0;
      vif.awvalid = 0;
      vif.wvalid = 0;
      vif.rready = 0;
      vif.bready = 0;
      return;
    end

    // address channels
    if (ar_cur == null && ar_q.size() > 0 && !rng.chance(gap_pct)) begin
      ar_cur = ar_q.pop_front();
      ar_cur.t_issue = now;
    end
    if (aw_cur == null && aw_q.size() > 0 && !rng.chance(gap_pct)) begin
      aw_cur = aw_q.pop_front();
      aw_cur.t_issue = now;
    end
    vif.arvalid = (ar_cur != null);
    if (ar_cur != null) begin
      vif.arid = 8'(ar_cur.id);
      vif.araddr = ar_cur.addr[51:0];
      vif.arlen = 8'(ar_cur.len);
      vif.arsize = 3'(ar_cur.size);
      vif.arburst = 2'(ar_cur.burst);
      vif.arlock = ar_cur.lock;
    end
    vif.awvalid = (aw_cur != null);
    if (aw_cur != null) begin
      vif.awid = 8'(aw_cur.id);
      vif.awaddr = aw_cur.addr[51:0];
      vif.awlen = 8'(aw_cur.len);
      vif.awsize = 3'(aw_cur.size);
      vif.awburst = 2'(aw_cur.burst);
      vif.awlock = aw_cur.lock;
    end

    // write data after its address, held once shown
    if (!w_shown && w_q.size() > 0 && !rng.chance(gap_pct)) w_shown = 1;
    vif.wvalid = w_shown;
    if (w_shown) begin
      vif.wdata = w_q[0].beat_data[w_beat];
      vif.wstrb = w_q[0].beat_strb[w_beat];
      vif.wlast = (w_beat == w_q[0].len);
    end

    vif.rready = rng.chance(rready_pct);
    vif.bready = rng.chance(bready_pct);
  endfunction
endclass
