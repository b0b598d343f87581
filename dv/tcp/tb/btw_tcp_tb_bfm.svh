typedef class btw_tcp_tb_env;

// the application on s_msg
class btw_tcp_tb_app;
  virtual btw_tcp_tb_axis_if vif;
  virtual btw_tcp_tb_ctl_if  ctl;
  btw_tcp_tb_env             env;
  btw_tcp_tb_rng             rng;
  mailbox #(btw_tcp_tb_msg)  queue;
  btw_tcp_tb_msg             current;
  int                        generation;
  bit                        continue_after_reset;
  int                        sent;
  int                        queued;
  // the model's count of ended messages just before the last beat moved
  int                        ended_before;
  longint                    last_decision      = -1;
  longint                    reset_cycle        = -1;

  function new(virtual btw_tcp_tb_axis_if vif, virtual btw_tcp_tb_ctl_if ctl, btw_tcp_tb_env env,
               btw_tcp_tb_rng rng);
    this.vif = vif;
    this.ctl = ctl;
    this.env = env;
    this.rng = rng;
    queue = new();
  endfunction

  function void push(btw_tcp_tb_msg msg);
    msg.id = queued++;
    void'(queue.try_put(msg));
  endfunction

  function bit idle();
    return current == null && queue.num() == 0;
  endfunction

  function void on_reset();
    btw_tcp_tb_msg msg;
    generation++;
    reset_cycle = ctl.cycle;
    if (!continue_after_reset) begin
      while (queue.try_get(msg)) begin
      end
    end
  endfunction

  function void drive_idle();
    vif.tvalid = 1'b0;
    vif.tlast  = 1'b0;
    vif.tuser  = 2'b00;
    vif.tkeep  = 8'h00;
    vif.tdata  = 64'h0;
    vif.tdest  = 3'd0;
  endfunction

  // beat b of the message: data, keep, last and user
  function void beat_value(btw_tcp_tb_msg msg, int b, output logic [63:0] data,
                           output logic [7:0] keep, output bit last, output bit [1:0] user);
    int length = msg.data.size();
    data = 64'h0;
    keep = 8'h00;
    last = 1'b0;
    user = 2'b00;
    if (msg.lone || (msg.ending == EndAbort && b == msg.abort_beats)) begin
      keep = 8'h01;
      last = 1'b1;
      user = 2'b01;
      return;
    end
    for (int i = 0; i < 8 && 8 * b + i < length; i++) begin
      data[8*i+:8] = msg.data[8*b+i];
      keep[i] = 1'b1;
    end
    if (msg.ending == EndAbort) return;
    last = 8 * b + 8 >= length;
    if (last) user = msg.ending == EndHold ? 2'b10 : 2'b00;
    if (msg.grammar == GrammarShortBeat && !last && b == (length / 8) / 2) keep = 8'h7F;
    if (msg.grammar == GrammarLastKeep && last) keep = keep == 8'h01 ? 8'h00 : 8'h05;
  endfunction

  // present one beat and wait for it to move; false when a reset cut the message
  task send_beat(btw_tcp_tb_msg msg, logic [63:0] data, logic [7:0] keep, bit last,
                 bit [1:0] user, int gap, output longint moved_cycle);
    int start_generation = generation;
    moved_cycle = -1;
    repeat (gap) begin
      drive_idle();
      @(negedge ctl.clk);
    end
    vif.tvalid = 1'b1;
    vif.tdata  = data;
    vif.tkeep  = keep;
    vif.tlast  = last;
    vif.tuser  = user;
    vif.tdest  = 3'(msg.conn);
    forever begin
      ended_before = tcpm_sts_queued();
      @(posedge ctl.clk);
      if (generation != start_generation && !continue_after_reset) break;
      if (vif.tready === 1'b1 && ctl.rst_n === 1'b1) begin
        moved_cycle = ctl.cycle;
        break;
      end
      @(negedge ctl.clk);
    end
    @(negedge ctl.clk);
    drive_idle();
  endtask

  task send(btw_tcp_tb_msg msg);
    logic   [63:0] data;
    logic   [ 7:0] keep;
    bit            last;
    bit     [ 1:0] user;
    longint        moved;
    int            start_generation = generation;

    if (msg.wait_ready) begin
      while (ctl.conn_ready[msg.conn] !== 1'b1) @(negedge ctl.clk);
    end
    for (int b = 0; b < msg.beats(); b++) begin
      int gap = (b > 0 && msg.gap_percent > 0 && rng.chance(msg.gap_percent)) ? rng.range(1, 3) : 0;
      beat_value(msg, b, data, keep, last, user);
      send_beat(msg, data, keep, last, user, gap, moved);
      if (generation != start_generation) begin
        cut_tail(msg, moved);
        return;
      end
      if (b == 0) begin
        msg.first_cycle = moved;
        if (!msg.lone) env.msg_started(msg);
      end
      if (last && !msg.lone) begin
        msg.last_cycle = moved;
        env.msg_last_beat(msg);
      end
    end
    if (msg.ending != EndHold || msg.lone) return;

    // the decision, or beats that break the grammar after the holding last beat
    if (msg.grammar == GrammarAfterHold) begin
      int extra = rng.range(1, 3);
      for (int b = 0; b <= extra; b++) begin
        send_beat(msg, rng.next64(), 8'hFF, b == extra, 2'b00, 0, moved);
        if (generation != start_generation) begin
          cut_tail(msg, moved);
          return;
        end
      end
      return;
    end
    send_beat(msg, 64'h0, 8'h00, 1'b1, {1'b0, !msg.decide_commit}, msg.decide_delay, moved);
    if (generation != start_generation) begin
      cut_tail(msg, moved);
      return;
    end
    msg.decision_cycle = moved;
    last_decision = moved;
    if (env.trace)
      $display("trace %0d: decision conn %0d commit %0b", moved, msg.conn, msg.decide_commit);
  endtask

  // the beat held over a reset moved after it; when it ended a message of its own (a tlast
  // beat that ends the skip), that message takes the next status
  function void cut_tail(btw_tcp_tb_msg msg, longint moved);
    btw_tcp_tb_msg tail;
    if (moved <= reset_cycle || tcpm_sts_queued() == ended_before) return;
    tail = new();
    tail.conn = msg.conn;
    env.order.push_back(tail);
  endfunction

  task run();
    drive_idle();
    forever begin
      @(negedge ctl.clk);
      if (ctl.rst_n !== 1'b1 || !queue.try_get(current)) continue;
      send(current);
      sent++;
      current = null;
    end
  endtask
endclass

// received data consumer on m_rx
class btw_tcp_tb_consumer;
  virtual btw_tcp_tb_axis_if vif;
  virtual btw_tcp_tb_ctl_if  ctl;
  btw_tcp_tb_env             env;
  btw_tcp_tb_rng             rng;
  int                        ready_percent = 100;
  bit                        held;
  logic               [76:0] held_beat;
  bit                        open;
  int                        open_conn;
  int                        beats;
  int                        packets       [8];
  int                        discarded     [8];
  longint                    last_move;

  function new(virtual btw_tcp_tb_axis_if vif, virtual btw_tcp_tb_ctl_if ctl, btw_tcp_tb_env env,
               btw_tcp_tb_rng rng);
    this.vif = vif;
    this.ctl = ctl;
    this.env = env;
    this.rng = rng;
  endfunction

  // a reset ends every transfer, so a held beat may go; the packet stays open for the discard beat
  function void on_reset();
    held = 1'b0;
  endfunction

  function void sample();
    logic [76:0] now_beat = {vif.tdata, vif.tkeep, vif.tlast, vif.tuser[0], vif.tdest};
    int failure;
    if (ctl.rst_n !== 1'b1) begin
      held = 1'b0;
      return;
    end
    if (held) begin
      env.check(vif.tvalid === 1'b1, "m_rx tvalid dropped before its beat moved");
      env.check(now_beat === held_beat, "m_rx beat changed before it moved");
    end
    held = vif.tvalid === 1'b1 && vif.tready !== 1'b1;
    held_beat = now_beat;
    if (vif.tvalid !== 1'b1 || vif.tready !== 1'b1) return;
    env.check(!$isunknown(now_beat), "m_rx beat has unknown bits");
    beats++;
    last_move = ctl.cycle;
    if (open) env.check(vif.tdest == 3'(open_conn) || (vif.tlast && vif.tuser[0]),
                        "m_rx tdest changed inside a packet");
    failure = tcpm_rx_beat(vif.tdata, int'(vif.tkeep), int'(vif.tlast), int'(vif.tuser[0]),
                           int'(vif.tdest));
    env.check(failure == 0, $sformatf("m_rx beat: %s", tcpm_error_text()));
    if (vif.tlast) begin
      open = 1'b0;
      if (vif.tuser[0]) discarded[vif.tdest]++;
      else packets[vif.tdest]++;
    end else begin
      env.check(vif.tkeep === 8'hFF, "m_rx beat before the last has every byte");
      open = 1'b1;
      open_conn = vif.tdest;
    end
  endfunction

  task run();
    vif.tready = 1'b0;
    forever begin
      @(negedge ctl.clk);
      vif.tready = ready_percent >= 100 || rng.chance(ready_percent);
    end
  endtask
endclass

// MAC transmit side: collects the engine's frames for the venue
class btw_tcp_tb_mac_tx;
  virtual btw_tcp_tb_axis_if   vif;
  virtual btw_tcp_tb_ctl_if    ctl;
  btw_tcp_tb_env               env;
  btw_tcp_tb_rng               rng;
  int                          ready_percent  = 100;
  int                          stall_left;
  bit                          held;
  logic                 [73:0] held_beat;
  bit                          in_frame;
  btw_tcp_tb_frame             frame;
  longint                      beat_cycles[$];
  int                          moved_beats;
  longint                      start;
  longint                      last_presented;
  longint                      last_finish;
  int                          good_frames;
  int                          error_frames;
  int                          cut_frames;
  // cycles in which tready was low since the last reset
  int                          not_ready;

  function new(virtual btw_tcp_tb_axis_if vif, virtual btw_tcp_tb_ctl_if ctl, btw_tcp_tb_env env,
               btw_tcp_tb_rng rng);
    this.vif = vif;
    this.ctl = ctl;
    this.env = env;
    this.rng = rng;
  endfunction

  function bit idle();
    return !in_frame && vif.tvalid !== 1'b1;
  endfunction

  // a reset cuts the frame on the wire, which the MAC ends as an underrun
  function void on_reset();
    if (in_frame) cut_frames++;
    in_frame = 1'b0;
    held = 1'b0;
    good_frames = 0;
    error_frames = 0;
  endfunction

  function void sample();
    logic [73:0] now_beat = {vif.tdata, vif.tkeep, vif.tlast, vif.tuser[0]};
    if (ctl.rst_n !== 1'b1) return;
    if (vif.tready !== 1'b1) not_ready++;
    if (held) begin
      env.check(now_beat === held_beat, "mac_tx beat changed before it moved");
    end
    if (in_frame && vif.tvalid !== 1'b1)
      env.check(0, "mac_tx tvalid dropped inside a frame (underrun)");
    held = vif.tvalid === 1'b1 && vif.tready !== 1'b1;
    held_beat = now_beat;
    if (vif.tvalid !== 1'b1) return;
    if (!in_frame) begin
      in_frame = 1'b1;
      frame = new();
      beat_cycles.delete();
      moved_beats = 0;
      start = ctl.cycle;
    end
    if (beat_cycles.size() == moved_beats) begin
      beat_cycles.push_back(ctl.cycle);
      if (vif.tlast === 1'b1) last_presented = ctl.cycle;
    end
    if (vif.tready !== 1'b1) return;
    env.check(!$isunknown(now_beat), "mac_tx beat has unknown bits");
    if (vif.tlast !== 1'b1)
      env.check(vif.tkeep === 8'hFF, "mac_tx beat before the last has every byte");
    else
      env.check(vif.tkeep != 0 && ((vif.tkeep + 8'h01) & vif.tkeep) == 0,
                "mac_tx last beat has contiguous tkeep from lane 0");
    for (int i = 0; i < 8; i++) if (vif.tkeep[i]) frame.data.push_back(vif.tdata[8*i+:8]);
    moved_beats++;
    if (vif.tlast === 1'b1) begin
      in_frame = 1'b0;
      last_finish = ctl.cycle;
      frame.mac_error = vif.tuser[0];
      if (frame.mac_error) error_frames++;
      else good_frames++;
      env.tx_frame(frame, start, beat_cycles, last_presented, ctl.cycle);
    end
  endfunction

  task run();
    vif.tready = 1'b0;
    forever begin
      @(negedge ctl.clk);
      if (stall_left > 0) begin
        stall_left--;
        vif.tready = 1'b0;
      end else begin
        vif.tready = ready_percent >= 100 || rng.chance(ready_percent);
      end
    end
  endtask
endclass

// lets a test change, drop or add frames on their way to the engine
virtual class btw_tcp_tb_rx_filter;
  pure virtual function void apply(btw_tcp_tb_frame frame, ref btw_tcp_tb_frame out[$]);
endclass

// MAC receive side: the venue's frames and crafted ones, back to back
class btw_tcp_tb_mac_rx;
  virtual btw_tcp_tb_axis_if vif;
  virtual btw_tcp_tb_ctl_if  ctl;
  btw_tcp_tb_env             env;
  btw_tcp_tb_frame           crafted     [$];
  btw_tcp_tb_frame           ready_frames[$];
  btw_tcp_tb_frame           current;
  btw_tcp_tb_rx_filter       filter;
  int                        beat;
  int                        wait_left;
  bit                        venue_enable = 1'b1;
  bit                        continue_after_reset;
  int                        frames;
  int                        verdicts    [4];
  longint                    last_done;
  longint                    first_cycles[$];

  function new(virtual btw_tcp_tb_axis_if vif, virtual btw_tcp_tb_ctl_if ctl, btw_tcp_tb_env env);
    this.vif = vif;
    this.ctl = ctl;
    this.env = env;
  endfunction

  function void push(btw_tcp_tb_frame f);
    crafted.push_back(f);
  endfunction

  function bit idle();
    return current == null && crafted.size() == 0 && ready_frames.size() == 0;
  endfunction

  function void on_reset();
    crafted.delete();
    ready_frames.delete();
    if (current != null) begin
      current.from_venue = 1'b0;
      if (!continue_after_reset) current = null;
    end
    frames = 0;
    foreach (verdicts[i]) verdicts[i] = 0;
  endfunction

  function void drive_idle();
    vif.tvalid = 1'b0;
    vif.tlast  = 1'b0;
    vif.tuser  = 2'b00;
    vif.tkeep  = 8'h00;
    vif.tdata  = 64'h0;
    vif.tdest  = 3'd0;
  endfunction

  // the next frame: a crafted one first, else the venue's, through the test's filter
  function void next_frame();
    int length;
    btw_tcp_tb_frame f;
    if (ready_frames.size() == 0 && crafted.size() > 0) ready_frames.push_back(crafted.pop_front());
    if (ready_frames.size() == 0 && venue_enable && ctl.rst_n === 1'b1) begin
      length = venue_poll(ctl.cycle);
      if (length > 0) begin
        f = new();
        for (int i = 0; i < length; i++) f.data.push_back(byte'(venue_rx_byte(i)));
        f.mac_error = venue_rx_error() != 0;
        f.from_venue = 1'b1;
        void'(f.parse());
        f.conn = env.conn_of_venue_frame(f);
        if (filter != null) filter.apply(f, ready_frames);
        else ready_frames.push_back(f);
      end
    end
    if (ready_frames.size() > 0) begin
      current = ready_frames.pop_front();
      beat = 0;
      wait_left = current.idle_before;
    end
  endfunction

  function void drive_beat();
    int base = 8 * beat;
    int bytes = current.data.size();
    vif.tvalid = 1'b1;
    vif.tlast  = base + 8 >= bytes;
    vif.tuser  = {1'b0, vif.tlast && current.mac_error};
    vif.tdata  = 64'h0;
    vif.tkeep  = 8'h00;
    for (int i = 0; i < 8 && base + i < bytes; i++) begin
      vif.tdata[8*i+:8] = current.data[base+i];
      vif.tkeep[i] = 1'b1;
    end
  endfunction

  // beats move in the cycle they are presented while tready is high
  function void sample();
    if (current == null || vif.tvalid !== 1'b1 || vif.tready !== 1'b1) return;
    if (beat == 0) first_cycles.push_back(ctl.cycle);
    if (first_cycles.size() > 4096) void'(first_cycles.pop_front());
    beat++;
    if (8 * beat < current.data.size()) return;
    if (current.from_venue && ctl.rst_n === 1'b1) venue_rx_done(ctl.cycle);
    if (ctl.rst_n === 1'b1) begin
      frames++;
      verdicts[env.expected_verdict(current)]++;
      env.rx_frame(current, ctl.cycle);
    end
    last_done = ctl.cycle;
    current = null;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(negedge ctl.clk);
      if (current == null) next_frame();
      if (current == null) begin
        drive_idle();
        continue;
      end
      if (wait_left > 0) begin
        wait_left--;
        drive_idle();
        continue;
      end
      drive_beat();
    end
  endtask
endclass

// AXI4-Lite host, one read and one write outstanding
class btw_tcp_tb_host;
  virtual btw_tcp_tb_axil_if vif;
  virtual btw_tcp_tb_ctl_if  ctl;
  btw_tcp_tb_env             env;
  btw_tcp_tb_rng             rng;
  int                        timeout = 20000;
  semaphore                  write_lock;
  semaphore                  read_lock;
  // cycle in which the last COMMAND write was applied
  longint                    command_applied;

  function new(virtual btw_tcp_tb_axil_if vif, virtual btw_tcp_tb_ctl_if ctl, btw_tcp_tb_env env,
               btw_tcp_tb_rng rng);
    this.vif   = vif;
    this.ctl   = ctl;
    this.env   = env;
    this.rng   = rng;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  function void drive_idle();
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
    vif.awaddr  = '0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.araddr  = '0;
  endfunction

  // address and data together or either one first, from a falling edge
  task write_now(int unsigned addr, int unsigned data, output int resp, input int lead = 99);
    int aw_wait;
    int w_wait;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int cycles = 0;

    if (lead == 99) lead = rng.range(-2, 2);
    aw_wait = lead > 0 ? lead : 0;
    w_wait  = lead < 0 ? -lead : 0;
    write_lock.get();
    vif.awaddr = addr[11:0];
    vif.wdata  = data;
    vif.wstrb  = 4'(rng.below(16));
    vif.bready = 1'b1;
    forever begin
      vif.awvalid = !aw_done && aw_wait == 0;
      vif.wvalid  = !w_done && w_wait == 0;
      @(posedge ctl.clk);
      if (vif.bvalid === 1'b1 && ctl.rst_n === 1'b1) begin
        env.check(aw_done && w_done, "write response after both address and data");
        resp = int'(vif.bresp);
        break;
      end
      if (ctl.rst_n === 1'b1) begin
        if (vif.awvalid && vif.awready === 1'b1) aw_done = 1'b1;
        if (vif.wvalid && vif.wready === 1'b1) w_done = 1'b1;
        if (aw_done && w_done && addr == RegCommand) command_applied = ctl.cycle;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      if (++cycles > timeout) begin
        env.check(0, $sformatf("write to 0x%03x not answered", addr));
        resp = -1;
        break;
      end
      @(negedge ctl.clk);
    end
    @(negedge ctl.clk);
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    write_lock.put();
  endtask

  task write(int unsigned addr, int unsigned data, output int resp, input int lead = 99);
    @(negedge ctl.clk);
    write_now(addr, data, resp, lead);
  endtask

  task read_now(int unsigned addr, output int unsigned data, output int resp);
    bit ar_done = 1'b0;
    int cycles = 0;

    read_lock.get();
    vif.araddr = addr[11:0];
    vif.rready = 1'b1;
    forever begin
      vif.arvalid = !ar_done;
      @(posedge ctl.clk);
      if (vif.rvalid === 1'b1 && ctl.rst_n === 1'b1) begin
        env.check(ar_done, "read data after its address");
        data = vif.rdata;
        resp = int'(vif.rresp);
        break;
      end
      if (vif.arvalid && vif.arready === 1'b1 && ctl.rst_n === 1'b1) ar_done = 1'b1;
      if (++cycles > timeout) begin
        env.check(0, $sformatf("read of 0x%03x not answered", addr));
        data = 0;
        resp = -1;
        break;
      end
      @(negedge ctl.clk);
    end
    @(negedge ctl.clk);
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
    read_lock.put();
  endtask

  task read(int unsigned addr, output int unsigned data, output int resp);
    @(negedge ctl.clk);
    read_now(addr, data, resp);
  endtask
endclass
