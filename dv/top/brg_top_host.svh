// host DMA injection for both streams of one instance
class brg_inj_host;
  virtual brg_top_if vif;
  brg_top_sb sb;
  int inst;

  brg_pkt queue[M_STREAMS][$];
  brg_pkt current[M_STREAMS];
  int beat[M_STREAMS];
  bit valid[M_STREAMS];
  int gap_pct;
  bit obey_room[M_STREAMS];
  longint inside_stalls[M_STREAMS];
  longint first_stalls[M_STREAMS];
  longint room_waits[M_STREAMS];
  longint beats_accepted[M_STREAMS];

  function new(virtual brg_top_if bus, brg_top_sb board, int index);
    vif = bus;
    sb = board;
    inst = index;
    gap_pct = 0;
    foreach (obey_room[s]) obey_room[s] = 1;
  endfunction

  function void reset();
    for (int s = 0; s < M_STREAMS; s++) begin
      queue[s].delete();
      current[s] = null;
      beat[s] = 0;
      valid[s] = 0;
    end
  endfunction

  function int pending(int s);
    return queue[s].size() + (current[s] != null ? 1 : 0);
  endfunction

  // stream 0 is sampled first, so first beats of one cycle are recorded in that order
  function void sample (longint cycle);
    for (int s = 0; s < M_STREAMS; s++) begin
      if (current[s] == null || !valid[s]) continue;
      if (vif.inj_tready[s]) begin
        beats_accepted[s]++;
        if (beat[s] == 0) sb.on_accept(inst, s, current[s], cycle);
        beat[s]++;
        if (beat[s] == current[s].beats.size()) begin
          sb.on_complete(current[s], cycle);
          current[s] = null;
          beat[s] = 0;
        end
        valid[s] = 0;
      end else if (beat[s] > 0) begin
        inside_stalls[s]++;
      end else begin
        first_stalls[s]++;
      end
    end
  endfunction

  function void drive();
    for (int s = 0; s < M_STREAMS; s++) begin
      if (current[s] == null && queue[s].size() > 0) begin
        if (!obey_room[s] || vif.inj_room[s*M_CLASSES+int'(queue[s][0].cmd.cls)])
          current[s] = queue[s].pop_front();
        else room_waits[s]++;
      end
      if (current[s] != null && !valid[s]) begin
        if (gap_pct == 0 || $urandom_range(99) >= gap_pct) valid[s] = 1;
      end
      vif.inj_tvalid[s] <= valid[s];
      if (valid[s]) begin
        vif.inj_tdata[s*512+:512] <= current[s].beats[beat[s]];
        vif.inj_tlast[s] <= (beat[s] == current[s].beats.size() - 1);
        vif.inj_tkeep[s*64+:64] <= {$urandom, $urandom};
        if (beat[s] == 0) vif.inj_tuser[s*128+:128] <= send_pack(current[s].cmd);
        else vif.inj_tuser[s*128+:128] <= {$urandom, $urandom, $urandom, $urandom};
      end
    end
  endfunction
endclass

// host ejection sink for both streams of one instance
class brg_ej_host;
  virtual brg_top_if vif;
  brg_top_sb sb;
  int inst;

  // ready modes: 0 random, 1 held low, 2 held high, 3 a 16-cycle pattern from bit 0 up
  int mode[M_STREAMS];
  int ready_pct;
  bit [15:0] pattern[M_STREAMS];
  int pattern_step;
  bit ready[M_STREAMS];
  bit [511:0] beats[M_STREAMS][$];
  bit [63:0] keeps[M_STREAMS][$];
  bit tusers[M_STREAMS][$];
  longint t_first[M_STREAMS];
  longint beats_taken[M_STREAMS];
  longint idle_ready[M_STREAMS];
  bit held_valid[M_STREAMS];
  bit [577:0] held_value[M_STREAMS];

  // with log_headers every header beat taken is kept with its cycle
  bit log_headers;
  bit [511:0] header_beats[$];
  longint header_cycles[$];

  function new(virtual brg_top_if bus, brg_top_sb board, int index);
    vif = bus;
    sb = board;
    inst = index;
    ready_pct = 100;
    foreach (mode[s]) mode[s] = 2;
  endfunction

  function void reset();
    for (int s = 0; s < M_STREAMS; s++) begin
      beats[s].delete();
      keeps[s].delete();
      tusers[s].delete();
      held_valid[s] = 0;
      ready[s] = 0;
    end
  endfunction

  function void sample (longint cycle);
    bit [577:0] value;
    for (int s = 0; s < M_STREAMS; s++) begin
      value = {vif.ej_tdata[s*512+:512], vif.ej_tkeep[s*64+:64], vif.ej_tlast[s], vif.ej_tuser[s]};
      if (held_valid[s] && !vif.ej_tvalid[s])
        sb.fail($sformatf("inst %0d ejection %0d valid dropped without ready", inst, s));
      if (held_valid[s] && vif.ej_tvalid[s] && value != held_value[s])
        sb.fail($sformatf("inst %0d ejection %0d beat changed while stalled", inst, s));
      held_valid[s] = vif.ej_tvalid[s] && !ready[s];
      held_value[s] = value;
      if (!vif.ej_tvalid[s] && ready[s]) idle_ready[s]++;
      if (vif.ej_tvalid[s] && ready[s]) begin
        if (beats[s].size() == 0) begin
          t_first[s] = cycle;
          if (log_headers) begin
            header_beats.push_back(vif.ej_tdata[s*512+:512]);
            header_cycles.push_back(cycle);
          end
        end
        beats[s].push_back(vif.ej_tdata[s*512+:512]);
        keeps[s].push_back(vif.ej_tkeep[s*64+:64]);
        tusers[s].push_back(vif.ej_tuser[s]);
        beats_taken[s]++;
        if (vif.ej_tlast[s]) begin
          sb.on_eject(inst, s, beats[s], keeps[s], tusers[s], t_first[s], cycle);
          beats[s].delete();
          keeps[s].delete();
          tusers[s].delete();
        end else if (beats[s].size() > M_MAX_PAYLOAD_FLITS + 1) begin
          sb.fail($sformatf("inst %0d ejection %0d packet longer than 65 beats", inst, s));
          beats[s].delete();
          keeps[s].delete();
          tusers[s].delete();
        end
      end
    end
  endfunction

  function void drive();
    for (int s = 0; s < M_STREAMS; s++) begin
      case (mode[s])
        0: ready[s] = ($urandom_range(99) < ready_pct);
        1: ready[s] = 0;
        3: ready[s] = pattern[s][pattern_step%16];
        default: ready[s] = 1;
      endcase
      vif.ej_tready[s] <= ready[s];
    end
    pattern_step++;
  endfunction
endclass

// receive command driver
class brg_cmd_host;
  virtual brg_top_if vif;
  brg_top_sb sb;
  int inst;
  bit [255:0] queue[$];
  bit valid;
  int accepted;

  function new(virtual brg_top_if bus, brg_top_sb board, int index);
    vif  = bus;
    sb   = board;
    inst = index;
  endfunction

  function void reset();
    queue.delete();
    valid = 0;
  endfunction

  function void sample (longint cycle);
    if (valid && vif.cmd_tready) begin
      sb.on_cmd(inst, queue.pop_front(), cycle);
      accepted++;
      valid = 0;
    end
  endfunction

  function void drive();
    if (!valid && queue.size() > 0) valid = 1;
    vif.cmd_tvalid <= valid;
    if (valid) vif.cmd_tdata <= queue[0];
  endfunction
endclass

// event sink with random ready
class brg_evt_host;
  virtual brg_top_if vif;
  brg_top_sb sb;
  int inst;
  int ready_pct;
  bit ready;
  bit held_valid;
  bit [127:0] held_value;
  int taken;

  // +lose_event=<type> hides the first event of that type from the scoreboard, to show that
  // the scoreboard fails a test with an expected event missing
  int lose_type;

  function new(virtual brg_top_if bus, brg_top_sb board, int index);
    vif = bus;
    sb = board;
    inst = index;
    ready_pct = 70;
    if (!$value$plusargs("lose_event=%d", lose_type)) lose_type = -1;
  endfunction

  function void reset();
    ready = 0;
    held_valid = 0;
  endfunction

  function void sample (longint cycle);
    if (held_valid && !vif.evt_tvalid)
      sb.fail($sformatf("inst %0d event valid dropped without ready", inst));
    if (held_valid && vif.evt_tvalid && vif.evt_tdata != held_value)
      sb.fail($sformatf("inst %0d event changed while stalled", inst));
    held_valid = vif.evt_tvalid && !ready;
    held_value = vif.evt_tdata;
    if (vif.evt_tvalid && ready) begin
      taken++;
      if (lose_type == int'(vif.evt_tdata[127:124])) begin
        $display("inst %0d: %s event %h hidden from the scoreboard", inst, ev_name(
                 vif.evt_tdata[127:124]), vif.evt_tdata);
        lose_type = -1;
      end else begin
        sb.on_event(inst, vif.evt_tdata, cycle);
      end
    end
  endfunction

  function void drive();
    ready = ($urandom_range(99) < ready_pct);
    vif.evt_tready <= ready;
  endfunction
endclass

// one register access
class brg_axil_req;
  bit write;
  bit [15:0] addr;
  bit [31:0] data;
  bit [3:0] strb;
  bit [1:0] resp;
  bit done;
  bit addr_done;
  bit data_done;
  longint t_addr;
  longint t_data;
  longint t_done;

  // a read presented in the same cycle as this write
  brg_axil_req partner;
endclass

// AXI4-Lite master, one access (or one write with a read beside it) at a time
class brg_axil_host;
  virtual brg_top_if vif;
  brg_top_sb sb;
  int inst;
  brg_axil_req queue[$];
  brg_axil_req current;
  brg_axil_req current_read;
  bit aw_valid;
  bit w_valid;
  bit ar_valid;
  bit b_ready;
  bit r_ready;

  function new(virtual brg_top_if bus, brg_top_sb board, int index);
    vif  = bus;
    sb   = board;
    inst = index;
  endfunction

  function void reset();
    queue.delete();
    current = null;
    current_read = null;
    aw_valid = 0;
    w_valid = 0;
    ar_valid = 0;
    b_ready = 0;
    r_ready = 0;
  endfunction

  function bit idle();
    return current == null && queue.size() == 0;
  endfunction

  function void sample (longint cycle);
    brg_axil_req wr;
    brg_axil_req rd;
    if (current == null) return;
    wr = current.write ? current : null;
    rd = current.write ? current_read : current;

    if (wr != null) begin
      if (aw_valid && vif.axil_awready) begin
        aw_valid = 0;
        wr.addr_done = 1;
        wr.t_addr = cycle;
      end
      if (w_valid && vif.axil_wready) begin
        w_valid = 0;
        wr.data_done = 1;
        wr.t_data = cycle;
      end
      if (b_ready && vif.axil_bvalid) begin
        if (!wr.addr_done || !wr.data_done)
          sb.fail($sformatf("inst %0d AXI write response before address and data", inst));
        if (vif.axil_bresp == 2'b00) sb.on_write(inst, wr.addr, wr.data, wr.strb,
                                                 (wr.t_addr < wr.t_data) ? wr.t_addr : wr.t_data);
        wr.resp   = vif.axil_bresp;
        wr.done   = 1;
        wr.t_done = cycle;
        b_ready   = 0;
      end
    end

    if (rd != null) begin
      if (ar_valid && vif.axil_arready) begin
        ar_valid = 0;
        rd.addr_done = 1;
        rd.t_addr = cycle;
      end
      if (r_ready && vif.axil_rvalid) begin
        if (!rd.addr_done) sb.fail($sformatf("inst %0d AXI read data before address", inst));
        rd.resp   = vif.axil_rresp;
        rd.data   = vif.axil_rdata;
        rd.done   = 1;
        rd.t_done = cycle;
        r_ready   = 0;
        sb.on_read(inst, rd.addr, rd.data, rd.resp, rd.t_addr, cycle);
      end
    end

    if ((wr == null || wr.done) && (rd == null || rd.done)) begin
      current = null;
      current_read = null;
    end
  endfunction

  function void drive();
    if (current == null && queue.size() > 0) begin
      current = queue.pop_front();
      if (current.write) begin
        aw_valid = 1;
        w_valid = 1;
        b_ready = 1;
        current_read = current.partner;
        if (current_read != null) begin
          ar_valid = 1;
          r_ready  = 1;
        end
      end else begin
        ar_valid = 1;
        r_ready  = 1;
      end
    end
    vif.axil_awvalid <= aw_valid;
    vif.axil_wvalid  <= w_valid;
    vif.axil_arvalid <= ar_valid;
    vif.axil_bready  <= b_ready;
    vif.axil_rready  <= r_ready;
    if (current != null) begin
      vif.axil_awaddr <= current.addr;
      vif.axil_araddr <= (current_read != null) ? current_read.addr : current.addr;
      vif.axil_wdata  <= current.data;
      vif.axil_wstrb  <= current.strb;
    end
  endfunction
endclass
