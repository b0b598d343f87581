package seq_win_tb_pkg;
  import btw_pkg::*;

  typedef bit [SeqWidth-1:0] seq_t;

  typedef enum {
    STEP_IDLE,
    STEP_RECORD,
    STEP_VERDICT,
    STEP_COMMAND,
    STEP_DECLARE
  } step_e;

  typedef struct {
    bit           is_vrd;
    int           line;
    btw_rec_tok_t rec;
    btw_verdict_e vrd;
    int           arrival;
  } token_t;

  typedef struct {
    step_e        kind;
    token_t       tok;
    btw_ses_cmd_t cmd;
    int           slot;
  } step_t;

  typedef struct {
    btw_win_item_t item;
    int            cycle;
  } timed_item_t;

  // a copy waiting for the other line's verdict
  typedef struct {
    int     slot;
    seq_t   seq;
    token_t tok;
    bit     frame_good;
  } parked_t;

  // window rules of the interface specification, one merge slot at a time
  class win_model;
    // sessions
    bit                                 enabled        [NumSessions];
    bit                                 stale          [NumSessions];
    seq_t                               commit_point   [NumSessions];
    bit                                 have_committed [NumSessions];
    seq_t                               committed_mark [NumSessions];
    bit                                 committed      [NumSessions] [seq_t];
    bit                                 lost           [NumSessions] [seq_t];
    bit                                 timer_run      [NumSessions];
    longint                             timer_count    [NumSessions];
    seq_t                               timer_mark     [NumSessions];
    int                                 holes          [NumSessions];
    seq_t                               lowest_unseen  [NumSessions];
    bit                                 hole_below_mark[NumSessions];
    longint                             period;

    // open frame of each line
    bit                                 open           [   NumLines];
    int                                 frame_slot     [   NumLines];
    seq_t                               pending        [   NumLines] [    $];
    bit                                 beyond         [   NumLines];
    seq_t                               beyond_seq     [   NumLines];
    parked_t                            parked         [   NumLines] [    $];

    // merge
    token_t                             queue          [   NumLines] [    $];
    step_t                              step;

    // expected outputs; verdict items and replays share one ordered queue
    timed_item_t                        fills[int];
    timed_item_t                        ordered        [          $];
    int                                 replays;
    btw_event_t                         events         [          $];
    bit          [WinCounters-1:0]      counters[int];
    bit          [NumSessions-1:0][1:0] states[int];
    bit                                 reason[int];

    // inhibit release after the last hole
    int                                 releases;
    int                                 release_worst;
    int                                 release_slow;
    int                                 beyond_reach;
    int                                 errors;
    step_t                              previous;
    int                                 previous_slot;

    function new(longint timer_period);
      period = timer_period;
      step.kind = STEP_IDLE;
      previous.kind = STEP_IDLE;
      states[0] = '0;
      counters[0] = '0;
      reason[-1] = 1'b0;
    endfunction

    function bit pending_on(int x, int s, seq_t n);
      if (!open[x] || frame_slot[x] != s) return 1'b0;
      for (int k = 0; k < pending[x].size(); k++) if (pending[x][k] == n) return 1'b1;
      return 1'b0;
    endfunction

    function int parked_at(int x, int s, seq_t n);
      foreach (parked[x][k]) if (parked[x][k].slot == s && parked[x][k].seq == n) return k;
      return -1;
    endfunction

    function void raise_mark(int s, seq_t n);
      if (!have_committed[s] || n > committed_mark[s]) committed_mark[s] = n;
      have_committed[s] = 1'b1;
    endfunction

    function bit seen(int s, seq_t n);
      return committed[s].exists(n) || lost[s].exists(n) || pending_on(0, s, n) ||
          pending_on(1, s, n);
    endfunction

    // highest of the committed and provisional marks
    function bit top(int s, output seq_t mark);
      bit any = have_committed[s];
      mark = committed_mark[s];
      for (int x = 0; x < NumLines; x++) begin
        if (open[x] && frame_slot[x] == s) begin
          for (int k = 0; k < pending[x].size(); k++) begin
            if (!any || pending[x][k] > mark) mark = pending[x][k];
            any = 1'b1;
          end
        end
      end
      return any;
    endfunction

    function void summarize(int s);
      seq_t mark;
      holes[s] = 0;
      lowest_unseen[s] = '0;
      hole_below_mark[s] = 1'b0;
      if (!enabled[s] || !top(s, mark) || mark < commit_point[s]) return;
      for (seq_t n = commit_point[s]; n <= mark; n++) begin
        if (!seen(s, n)) begin
          if (holes[s] == 0) lowest_unseen[s] = n;
          holes[s]++;
          if (have_committed[s] && n < committed_mark[s]) hole_below_mark[s] = 1'b1;
        end
      end
    endfunction

    function void advance(int s);
      while (committed[s].exists(
          commit_point[s]
      ) || lost[s].exists(
          commit_point[s]
      )) begin
        committed[s].delete(commit_point[s]);
        lost[s].delete(commit_point[s]);
        commit_point[s]++;
      end
    endfunction

    function bit any_reason();
      for (int x = 0; x < NumLines; x++) if (beyond[x]) return 1'b1;
      for (int s = 0; s < NumSessions; s++) begin
        if (enabled[s] && (holes[s] != 0 || stale[s])) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit [NumSessions-1:0][1:0] state_word();
      bit [NumSessions-1:0][1:0] word;
      for (int s = 0; s < NumSessions; s++) begin
        if (!enabled[s]) word[s] = 2'd0;
        else if (stale[s]) word[s] = 2'd3;
        else if (holes[s] != 0) word[s] = 2'd2;
        else word[s] = 2'd1;
      end
      return word;
    endfunction

    function bit timers_idle();
      foreach (timer_run[s]) if (timer_run[s]) return 1'b0;
      return 1'b1;
    endfunction

    function bit [NumSessions-1:0] requests();
      for (int s = 0; s < NumSessions; s++) begin
        requests[s] = enabled[s] && timer_run[s] && timer_count[s] == 0;
      end
    endfunction

    static function btw_win_item_t fill_item(token_t t);
      btw_win_item_t item = '0;
      item.kind = WIN_FILL;
      item.line = t.line[0];
      item.pending = 1'b1;
      item.slot = t.rec.slot;
      item.seq = t.rec.seq;
      item.opt_id = t.rec.opt_id_raw[OptIdWidth-1:0];
      item.sell = t.rec.side_raw[0];
      item.qty = t.rec.qty_raw[QtyMagWidth-1:0];
      if (t.rec.opt_id_raw >= NumOptions) item.reject = REJ_OPT_ID;
      else if (t.rec.side_raw > 1) item.reject = REJ_SIDE;
      else if (t.rec.qty_raw == 0 || t.rec.qty_raw > QtyMax) item.reject = REJ_QTY;
      else item.reject = REJ_NONE;
      item.opt_id_low = t.rec.opt_id_raw[15:0];
      item.side_raw = t.rec.side_raw;
      item.qty_low = t.rec.qty_raw[23:0];
      return item;
    endfunction

    static function btw_event_t event_words(btw_evt_type_e kind, int s, seq_t number, int count);
      btw_event_t e = '0;
      e.w0 = {kind, 5'd0, 3'(s), 16'd0};
      e.w1 = number[31:0];
      e.w2 = number[63:32];
      e.w3 = kind == EVT_LOST ? 32'(count) : 32'd0;
      return e;
    endfunction

    function void timer_update(int s, bit restart);
      if (!enabled[s] || stale[s] || !hole_below_mark[s] || period == 0) begin
        timer_run[s]   = 1'b0;
        timer_count[s] = 0;
      end else if (restart || !timer_run[s]) begin
        timer_run[s]   = 1'b1;
        timer_count[s] = period;
        timer_mark[s]  = committed_mark[s];
      end else if (timer_count[s] != 0) begin
        timer_count[s]--;
      end
    endfunction

    // the op in the merge slot during this cycle
    function void apply(int cycle, bit inhibit_now, int low_since);
      int s = 0;
      bit was_gap;
      bit now_gap;
      bit restart = 1'b0;
      bit release_fill = 1'b0;
      bit [WinCounters-1:0] count = '0;
      bit primary_valid = 1'b0;
      btw_event_t primary;

      case (step.kind)
        STEP_RECORD: begin
          int   x = step.tok.line;
          seq_t n = step.tok.rec.seq;
          s = int'(step.tok.rec.slot);
          was_gap = enabled[s] && holes[s] != 0;
          if (!open[x]) begin
            open[x] = 1'b1;
            frame_slot[x] = s;
            pending[x].delete();
            beyond[x] = 1'b0;
          end
          if (!enabled[s]) begin
            count[CNT_WIN_DISABLED] = 1'b1;
          end else if (n < commit_point[s] || committed[s].exists(
                  n
              ) || lost[s].exists(
                  n
              ) || parked_at(
                  0, s, n
              ) >= 0 || parked_at(
                  1, s, n
              ) >= 0 || pending_on(
                  x, s, n
              )) begin
            count[CNT_WIN_DUPLICATE] = 1'b1;
          end else if (pending_on(1 - x, s, n)) begin
            if (parked[x].size() < ParkPerLine) begin
              parked[x].push_back('{slot: s, seq: n, tok: step.tok, frame_good: 1'b0});
              count[CNT_WIN_PARKED] = 1'b1;
            end else begin
              count[CNT_WIN_DUPLICATE] = 1'b1;
            end
          end else if (n >= commit_point[s] + seq_t'(WindowSize)) begin
            if (!beyond[x]) begin
              beyond[x] = 1'b1;
              beyond_seq[x] = n;
            end
          end else begin
            count[CNT_WIN_ACCEPTED] = 1'b1;
            pending[x].push_back(n);
            fills[cycle+2] = '{item: fill_item(step.tok), cycle: cycle + 2};
            release_fill   = 1'b1;
          end
          summarize(s);
        end

        STEP_VERDICT: begin
          int x = step.tok.line;
          bit good = step.tok.vrd == VRD_OK;
          btw_win_item_t item = '0;
          s = frame_slot[x];
          was_gap = enabled[s] && holes[s] != 0;
          item.kind = good ? WIN_COMMIT : WIN_ROLLBACK;
          item.line = x[0];
          item.slot = 3'(s);
          ordered.push_back('{item: item, cycle: cycle});
          if (open[x] && enabled[s]) begin
            int y = 1 - x;
            if (good) begin
              for (int k = 0; k < pending[x].size(); k++) begin
                int p = parked_at(y, s, pending[x][k]);
                committed[s][pending[x][k]] = 1'b1;
                raise_mark(s, pending[x][k]);
                if (p >= 0) parked[y].delete(p);
              end
              foreach (parked[x][k]) parked[x][k].frame_good = 1'b1;
              if (beyond[x] && !stale[s]) begin
                stale[s] = 1'b1;
                count[CNT_WIN_STALE] = 1'b1;
                primary = event_words(EVT_STALE, s, beyond_seq[x], 0);
                primary_valid = 1'b1;
              end
            end else begin
              seq_t reopened[$];
              bit   had_mark = have_committed[s];
              seq_t mark = committed_mark[s];
              for (int k = 0; k < pending[x].size(); k++) begin
                seq_t n = pending[x][k];
                int   p = parked_at(y, s, n);
                if (p < 0) begin
                  reopened.push_back(n);
                end else begin
                  parked_t copy = parked[y][p];
                  btw_win_item_t replay = fill_item(copy.tok);
                  parked[y].delete(p);
                  replay.replay  = 1'b1;
                  replay.pending = !copy.frame_good;
                  if (copy.frame_good) begin
                    committed[s][n] = 1'b1;
                    raise_mark(s, n);
                  end else begin
                    pending[y].push_back(n);
                  end
                  ordered.push_back('{item: replay, cycle: cycle});
                  replays++;
                end
              end
              // a reopened hole lies below the committed mark as it stood before
              foreach (reopened[k]) begin
                if (had_mark && reopened[k] < mark) restart = 1'b1;
              end
              for (int k = parked[x].size() - 1; k >= 0; k--) begin
                if (!parked[x][k].frame_good) parked[x].delete(k);
              end
            end
          end
          open[x] = 1'b0;
          pending[x].delete();
          beyond[x] = 1'b0;
          if (enabled[s]) advance(s);
          summarize(s);
        end

        STEP_COMMAND: begin
          s = int'(step.cmd.slot);
          was_gap = enabled[s] && holes[s] != 0;
          if (step.cmd.kind == SES_DISABLE) begin
            enabled[s] = 1'b0;
          end else begin
            enabled[s] = 1'b1;
            commit_point[s] = step.cmd.first_seq;
          end
          stale[s] = 1'b0;
          have_committed[s] = 1'b0;
          committed[s].delete();
          lost[s].delete();
          for (int x = 0; x < NumLines; x++) begin
            if (open[x] && frame_slot[x] == s) begin
              pending[x].delete();
              beyond[x] = 1'b0;
            end
            for (int k = parked[x].size() - 1; k >= 0; k--) begin
              if (parked[x][k].slot == s) parked[x].delete(k);
            end
          end
          summarize(s);
        end

        STEP_DECLARE: begin
          s = step.slot;
          was_gap = enabled[s] && holes[s] != 0;
          if (enabled[s] && timer_run[s] && timer_count[s] == 0) begin
            int   lost_count = 0;
            seq_t first = '0;
            for (seq_t n = commit_point[s]; n <= timer_mark[s]; n++) begin
              if (!seen(s, n)) begin
                if (lost_count == 0) first = n;
                lost[s][n] = 1'b1;
                lost_count++;
              end
            end
            if (lost_count != 0) begin
              count[CNT_WIN_LOST] = 1'b1;
              primary = event_words(EVT_LOST, s, first, lost_count);
              primary_valid = 1'b1;
            end
            advance(s);
            restart = 1'b1;
            summarize(s);
          end
        end

        default: was_gap = 1'b0;
      endcase

      // events; session commands and stale sessions raise no gap events
      if (step.kind == STEP_COMMAND || stale[s]) was_gap = 1'b0;
      if (step.kind != STEP_IDLE) begin
        now_gap = enabled[s] && holes[s] != 0 && !stale[s] && step.kind != STEP_COMMAND;
        if (primary_valid) events.push_back(primary);
        if (now_gap && !was_gap) begin
          events.push_back(event_words(EVT_GAP_OPEN, s, lowest_unseen[s], 0));
        end else if (was_gap && !now_gap) begin
          events.push_back(event_words(EVT_GAP_CLOSE, s, commit_point[s], 0));
        end
      end

      counters[cycle+1] = count;
      for (int q = 0; q < NumSessions; q++) timer_update(q, restart && q == s);
      states[cycle+1] = state_word();
      reason[cycle]   = any_reason();

      // the record that fills the last hole, after which the inhibit may drop
      // in this cycle and must be down by the next
      if (release_fill && reason[cycle-1] && !reason[cycle]) begin
        int waited = cycle - step.tok.arrival;
        int latency = (inhibit_now ? cycle + 1 : low_since) - step.tok.arrival;
        bit blocked = previous_slot == s && (previous.kind == STEP_COMMAND ||
            previous.kind == STEP_DECLARE ||
            (previous.kind == STEP_VERDICT && previous.tok.vrd != VRD_OK));
        releases++;
        if (latency > release_worst) release_worst = latency;
        if (latency > 2) release_slow++;
        // The early release predicts the first held token, so a record taken
        // on arrival or after one slot releases it within 2 cycles, and one
        // that waited two slots within 3
        if ((latency > 2 && waited <= 2) || (latency > 3 && waited == 3)) begin
          $display(
              "ERROR cycle %0d: inhibit for session %0d released %0d cycles after the record%s",
              cycle, s, latency, blocked ? " (behind an op of its session)" : "");
          errors++;
        end
        if (waited > 3) beyond_reach++;
      end
      previous = step;
      previous_slot = s;
    endfunction

    // chooses the op for the merge slot of the next cycle
    // A line whose record waits on the verdict-order interlock (hold) gives
    // the slot to the other line; its verdicts still go.
    function step_t merge(int cycle, token_t arrivals[$], bit ses_valid, btw_ses_cmd_t cmd,
                          bit [NumSessions-1:0] lost_request, output bit ready,
                          input bit [NumLines-1:0] hold = '0);
      step_t next;
      int line = -1;
      next.kind = STEP_IDLE;
      foreach (arrivals[k]) begin
        token_t t = arrivals[k];
        t.arrival = cycle;
        queue[t.line].push_back(t);
      end
      for (int x = 0; x < NumLines; x++) begin
        if (queue[x].size() == 0) continue;
        if (hold[x] && !queue[x][0].is_vrd) continue;
        if (line < 0 || queue[x][0].arrival < queue[line][0].arrival) begin
          line = x;
        end
      end
      ready = line < 0;
      if (line >= 0) begin
        next.tok  = queue[line].pop_front();
        next.kind = next.tok.is_vrd ? STEP_VERDICT : STEP_RECORD;
      end else if (ses_valid) begin
        next.kind = STEP_COMMAND;
        next.cmd  = cmd;
      end else if (lost_request != '0 && step.kind != STEP_DECLARE) begin
        // the lowest session declares, but not right behind its own verdict
        int lowest = 0;
        for (int q = NumSessions - 1; q >= 0; q--) if (lost_request[q]) lowest = q;
        if (!(step.kind == STEP_VERDICT && previous_slot == lowest)) begin
          next.kind = STEP_DECLARE;
          next.slot = lowest;
        end
      end
      return next;
    endfunction

  endclass

endpackage
