typedef class btw_tb_env;

typedef struct {
  longint cycle;
  longint beat_cycle;
  int     line;
  int     handle;
  int     token;
  int     generation;
  int     order;
} btw_tb_token_t;

// tokens enter the merge 2 cycles after their beat, line A ahead of line B in one cycle
class btw_tb_merge;
  virtual btw_tb_ctl_if ctl;
  btw_tb_env            env;
  btw_tb_token_t        pending[$];
  int                   pushed;

  function new(virtual btw_tb_ctl_if ctl, btw_tb_env env);
    this.ctl = ctl;
    this.env = env;
  endfunction

  function void push(btw_tb_token_t token);
    token.order = pushed++;
    pending.push_back(token);
  endfunction

  function bit empty();
    return pending.size() == 0;
  endfunction

  function void step(longint now);
    forever begin
      int best = -1;
      foreach (pending[i]) begin
        if (pending[i].cycle > now) continue;
        if (best < 0 || pending[i].cycle < pending[best].cycle ||
            (pending[i].cycle == pending[best].cycle && (pending[i].line < pending[best].line ||
            (pending[i].line == pending[best].line && pending[i].order < pending[best].order))))
          best = i;
      end
      if (best < 0) break;
      env.merge_token(pending[best]);
      pending.delete(best);
    end
    btw_model_tick(now);
    // the latency figure holds only while the engine is armed and no inhibit is asserted
    if (btw_model_inhibit() || !btw_model_armed()) env.inhibit_seen = now;
  endfunction

  task run();
    forever begin
      @(posedge ctl.clk);
      step(ctl.cycle);
    end
  endtask
endclass

class btw_tb_mac;
  int                     line;
  virtual btw_tb_axis_if  vif;
  virtual btw_tb_ctl_if   ctl;
  btw_tb_env              env;
  btw_tb_merge            merge;
  mailbox #(btw_tb_frame) frames;
  btw_tb_frame            current;
  int                     beat;
  int                     first_beat;
  int                     wait_left;
  int                     pause_left;
  bit                     started;
  int                     handle;
  int                     generation;
  int                     token_beat   [$];
  int                     sent;
  // cycles of each frame's last beat and of its first record's beat
  longint                 ends         [$];
  longint                 first_records[$];

  function new(int line, virtual btw_tb_axis_if vif, virtual btw_tb_ctl_if ctl, btw_tb_env env,
               btw_tb_merge merge);
    this.line = line;
    this.vif = vif;
    this.ctl = ctl;
    this.env = env;
    this.merge = merge;
    frames = new();
  endfunction

  function void push(btw_tb_frame f);
    void'(frames.try_put(f));
  endfunction

  function bit idle();
    return current == null && frames.num() == 0;
  endfunction

  function void flush();
    btw_tb_frame f;
    while (frames.try_get(
        f
    )) begin
    end
  endfunction

  function void drive_idle();
    vif.tvalid = 1'b0;
    vif.tlast  = 1'b0;
    vif.tuser  = 1'b0;
    vif.tkeep  = 8'h00;
    vif.tdata  = 64'h0;
  endfunction

  // the model parses the frame with the configuration in force at its first beat; the rest
  // of a frame cut by a reset is a frame of its own once the MAC has paused inside it
  function void start(int from_beat = 0);
    int outcome;
    int base = 8 * from_beat;
    for (int i = base; i < current.data.size(); i++)
    btw_model_rx_byte(i - base, int'(current.data[i]));
    handle = btw_model_rx_frame(line, current.data.size() - base, int'(current.mac_error),
                                int'(env.init_busy));
    generation = env.generation;
    first_beat = from_beat;
    token_beat.delete();
    for (int t = 0; t < btw_model_rx_tokens(handle); t++)
    token_beat.push_back(from_beat + btw_model_rx_token_byte(handle, t) / 8);
    outcome = btw_model_rx_outcome(handle);
    if (current.expect_outcome >= 0 && from_beat == 0)
      env.check(
          outcome == current.expect_outcome, $sformatf(
          "frame %s outcome: model %0d, manifest %0d", current.name, outcome, current.expect_outcome
          ));
  endfunction

  function void drive_beat();
    int bytes = current.data.size();
    int base = 8 * beat;
    int last = base + 8 >= bytes;
    vif.tvalid = 1'b1;
    vif.tlast  = last;
    vif.tuser  = last && current.mac_error;
    vif.tdata  = 64'h0;
    vif.tkeep  = 8'h00;
    for (int i = 0; i < 8 && base + i < bytes; i++) begin
      vif.tdata[8*i+:8] = current.data[base+i];
      vif.tkeep[i] = 1'b1;
    end
    if (token_beat.size() > 1 && token_beat[0] == beat) first_records.push_back(ctl.cycle);
    foreach (token_beat[t]) begin
      if (token_beat[t] == beat) begin
        btw_tb_token_t token;
        token.cycle = ctl.cycle + 2;
        token.beat_cycle = ctl.cycle;
        token.line = line;
        token.handle = handle;
        token.token = t;
        token.generation = generation;
        merge.push(token);
      end
    end
    beat++;
    if (8 * beat >= bytes) begin
      current = null;
      sent++;
      ends.push_back(ctl.cycle);
      if (ends.size() > 64) void'(ends.pop_front());
      if (first_records.size() > 64) void'(first_records.pop_front());
    end
  endfunction

  task run();
    drive_idle();
    forever begin
      @(negedge ctl.clk);
      if (current == null && frames.try_get(current)) begin
        beat = 0;
        started = 0;
        wait_left = current.idle_before;
        pause_left = current.pause_cycles;
      end
      if (current == null) begin
        drive_idle();
        continue;
      end
      if (wait_left > 0) begin
        wait_left--;
        drive_idle();
        continue;
      end
      if (!started) begin
        if (vif.tready !== 1'b1) begin
          drive_idle();
          continue;
        end
        start();
        started = 1;
      end
      if (beat == current.pause_at && pause_left > 0) begin
        pause_left--;
        drive_idle();
        if (pause_left == 0 && generation != env.generation) start(beat);
        continue;
      end
      drive_beat();
    end
  endtask
endclass

class btw_tb_msg;
  longint             first_cycle;
  longint             idle_since;
  longint             inhibit_seen;
  byte unsigned       data         [$];
  bit           [7:0] keep         [$];
  bit                 aborted;
endclass

// tcp engine: random tready, abort handling, stream stability
class btw_tb_tcp;
  virtual btw_tb_axis_if        vif;
  virtual btw_tb_ctl_if         ctl;
  btw_tb_env                    env;
  btw_tb_rng                    rng;
  int                           ready_percent      = 100;
  int                           hold_after         = -1;
  btw_tb_msg                    open;
  bit                           expect_lone_abort;
  bit                           held;
  logic                  [73:0] held_beat;
  longint                       last_end;
  int                           beats;

  function new(virtual btw_tb_axis_if vif, virtual btw_tb_ctl_if ctl, btw_tb_env env,
               btw_tb_rng rng);
    this.vif = vif;
    this.ctl = ctl;
    this.env = env;
    this.rng = rng;
  endfunction

  function void on_reset();
    open = null;
    held = 1'b0;
    expect_lone_abort = 1'b1;
  endfunction

  function bit idle();
    return open == null && vif.tvalid !== 1'b1;
  endfunction

  function void sample ();
    logic [73:0] now_beat;
    now_beat = {vif.tdata, vif.tkeep, vif.tlast, vif.tuser};

    if (held) begin
      env.check(vif.tvalid === 1'b1, "egress tvalid dropped before the beat was accepted");
      env.check(now_beat === held_beat, "egress beat changed before it was accepted");
    end
    held = vif.tvalid === 1'b1 && vif.tready !== 1'b1;
    held_beat = now_beat;
    if (vif.tvalid !== 1'b1) return;

    if (open == null && !(vif.tlast && vif.tuser)) begin
      open = new();
      open.first_cycle = ctl.cycle;
      open.idle_since = last_end;
      env.msg_first(open);
    end
    if (vif.tready !== 1'b1) return;

    beats++;
    if (vif.tlast && vif.tuser) begin
      env.check(vif.tkeep == 8'h01 && vif.tdata == 64'h0,
                "abort beat has tkeep 0x01 and zero data");
      last_end = ctl.cycle;
      if (open != null) begin
        env.check(!expect_lone_abort, "first egress beat after reset is a lone abort beat");
        expect_lone_abort = 1'b0;
        open.aborted = 1'b1;
        env.msg_end(open);
        open = null;
      end else if (expect_lone_abort) begin
        expect_lone_abort = 1'b0;
      end else begin
        env.msg_abort_empty();
      end
      return;
    end

    env.check(!expect_lone_abort, "first egress beat after reset is a lone abort beat");
    expect_lone_abort = 1'b0;
    env.check(vif.tuser == 1'b0, "tuser low on message beats");
    open.keep.push_back(vif.tkeep);
    for (int i = 0; i < 8; i++) if (vif.tkeep[i]) open.data.push_back(vif.tdata[8*i+:8]);
    if (vif.tlast) begin
      last_end = ctl.cycle;
      env.msg_end(open);
      open = null;
    end
  endfunction

  task run();
    vif.tready = 1'b0;
    fork
      forever begin
        @(negedge ctl.clk);
        if (hold_after >= 0) vif.tready = beats < hold_after;
        else vif.tready = ready_percent >= 100 || rng.chance(ready_percent);
      end
      forever begin
        @(posedge ctl.clk);
        if (ctl.rst_n !== 1'b1) continue;
        sample ();
      end
    join_none
  endtask
endclass

// axi4-lite master, one access at a time per channel pair
class btw_tb_host;
  virtual btw_tb_axil_if vif;
  virtual btw_tb_ctl_if  ctl;
  btw_tb_env             env;
  btw_tb_rng             rng;
  int                    timeout     = 200000;
  semaphore              write_lock;
  semaphore              read_lock;

  function new(virtual btw_tb_axil_if vif, virtual btw_tb_ctl_if ctl, btw_tb_env env,
               btw_tb_rng rng);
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

  // address and data go together or one ahead of the other, starting at a falling edge
  task write_now(int unsigned addr, int unsigned data, output int resp);
    int lead = rng.range(-2, 2);
    int aw_wait = lead > 0 ? lead : 0;
    int w_wait = lead < 0 ? -lead : 0;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int cycles = 0;

    write_lock.get();
    vif.awaddr = addr[11:0];
    vif.wdata  = data;
    vif.wstrb  = 4'(rng.below(16));
    vif.bready = 1'b1;
    forever begin
      vif.awvalid = !aw_done && aw_wait == 0;
      vif.wvalid  = !w_done && w_wait == 0;
      @(posedge ctl.clk);
      if (vif.bvalid === 1'b1) begin
        env.check(aw_done && w_done, "write response after both address and data");
        resp = int'(vif.bresp);
        break;
      end
      if (vif.awvalid && vif.awready === 1'b1) aw_done = 1'b1;
      if (vif.wvalid && vif.wready === 1'b1) w_done = 1'b1;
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

  task write(int unsigned addr, int unsigned data, output int resp);
    @(negedge ctl.clk);
    write_now(addr, data, resp);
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
      if (vif.rvalid === 1'b1) begin
        env.check(ar_done, "read data after its address");
        data = vif.rdata;
        resp = int'(vif.rresp);
        break;
      end
      if (vif.arvalid && vif.arready === 1'b1) ar_done = 1'b1;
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
